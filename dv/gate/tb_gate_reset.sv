`timescale 1ns / 10ps

module tb_gate_reset;
  import dkt_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  logic                                           clk;
  logic                                           rst_n;
  strap_t                                         strap;
  logic       [   NUM_CORES-1:0]                  core_req_valid;
  logic       [   NUM_CORES-1:0]                  core_req_ready;
  core_req_t  [   NUM_CORES-1:0]                  core_req;
  logic       [   NUM_CORES-1:0]                  core_resp_valid;
  logic       [   NUM_CORES-1:0]                  core_resp_ready;
  core_resp_t [   NUM_CORES-1:0]                  core_resp;
  logic                                           axi_ar_valid;
  logic                                           axi_ar_ready;
  axi_ar_t                                        axi_ar;
  logic                                           axi_r_valid;
  logic                                           axi_r_ready;
  axi_r_t                                         axi_r;
  logic                                           up_tx_valid;
  sdn_flit_t                                      up_tx_flit;
  logic       [ SDN_CLASSES-1:0]                  up_tx_credit;
  logic                                           up_rx_valid;
  sdn_flit_t                                      up_rx_flit;
  logic       [ SDN_CLASSES-1:0]                  up_rx_credit;
  logic       [NUM_CHILDREN-1:0]                  down_tx_valid;
  sdn_flit_t  [NUM_CHILDREN-1:0]                  down_tx_flit;
  logic       [NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_tx_credit;
  logic       [NUM_CHILDREN-1:0]                  down_rx_valid;
  sdn_flit_t  [NUM_CHILDREN-1:0]                  down_rx_flit;
  logic       [NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_rx_credit;

  dkt_top dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .strap_i          (strap),
    .core_req_valid_i (core_req_valid),
    .core_req_ready_o (core_req_ready),
    .core_req_i       (core_req),
    .core_resp_valid_o(core_resp_valid),
    .core_resp_ready_i(core_resp_ready),
    .core_resp_o      (core_resp),
    .axi_ar_valid_o   (axi_ar_valid),
    .axi_ar_ready_i   (axi_ar_ready),
    .axi_ar_o         (axi_ar),
    .axi_r_valid_i    (axi_r_valid),
    .axi_r_ready_o    (axi_r_ready),
    .axi_r_i          (axi_r),
    .up_tx_valid_o    (up_tx_valid),
    .up_tx_flit_o     (up_tx_flit),
    .up_tx_credit_i   (up_tx_credit),
    .up_rx_valid_i    (up_rx_valid),
    .up_rx_flit_i     (up_rx_flit),
    .up_rx_credit_o   (up_rx_credit),
    .down_tx_valid_o  (down_tx_valid),
    .down_tx_flit_o   (down_tx_flit),
    .down_tx_credit_i (down_tx_credit),
    .down_rx_valid_i  (down_rx_valid),
    .down_rx_flit_i   (down_rx_flit),
    .down_rx_credit_o (down_rx_credit)
  );

  initial begin
    clk = 1'b0;
    forever #1.3 clk = ~clk;
  end

  // every valid, ready and credit output of the block
  function automatic string unknown_controls();
    string names;
    names = "";
    if ($isunknown(core_req_ready)) names = {names, " core_req_ready_o"};
    if ($isunknown(core_resp_valid)) names = {names, " core_resp_valid_o"};
    if ($isunknown(axi_ar_valid)) names = {names, " axi_ar_valid_o"};
    if ($isunknown(axi_r_ready)) names = {names, " axi_r_ready_o"};
    if ($isunknown(up_tx_valid)) names = {names, " up_tx_valid_o"};
    if ($isunknown(up_rx_credit)) names = {names, " up_rx_credit_o"};
    if ($isunknown(down_tx_valid)) names = {names, " down_tx_valid_o"};
    if ($isunknown(down_rx_credit)) names = {names, " down_rx_credit_o"};
    return names;
  endfunction

  // Flops, RAM contents, reset and the data inputs start unknown, with valid, ready, credit and
  // strap inputs driven as a lone root instance with no traffic. The op of each core request is
  // driven as well, because core_req_ready_o selects on it between the fence grant and the skid.
  initial begin
    int failures;
    string names;
    core_req_t idle_req;

    failures = 0;
    rst_n = 1'bx;
    strap.instance_id = '0;
    strap.root = 1'b1;
    strap.child_present = '0;
    core_req_valid = '0;
    idle_req = 'x;
    idle_req.op = OP_TRANSLATE;
    core_req = {NUM_CORES{idle_req}};
    core_resp_ready = '0;
    axi_ar_ready = 1'b0;
    axi_r_valid = 1'b0;
    axi_r = 'x;
    up_tx_credit = '0;
    up_rx_valid = 1'b0;
    up_rx_flit = 'x;
    down_tx_credit = '0;
    down_rx_valid = '0;
    down_rx_flit = 'x;

    repeat (2) @(posedge clk);
    @(negedge clk) rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      names = unknown_controls();
      if (names != "") begin
        failures++;
        if (failures <= 10) $display("ERROR cycle %0d after reset: unknown%s", cycle, names);
      end
    end

    if (failures == 0) begin
      $display("every control output known for %0d cycles after reset", CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("ERROR %0d of %0d cycles after reset with an unknown control output", failures,
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule

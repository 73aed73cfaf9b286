module tb_top;
  import dkt_pkg::*;
  import tb_pkg::*;

  localparam int HALF_PERIOD = 5;

  logic clk;
  strap_t strap;
  sdn_flit_t up_tx_flit;
  sdn_flit_t [NUM_CHILDREN-1:0] down_tx_flit;

  tb_dut_if dut_if (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // a lone instance is the root of its own tree
  assign strap = '{instance_id: '0, root: 1'b1, child_present: '0};

  dkt_top dut (
    .clk_i            (clk),
    .rst_ni           (dut_if.rst_n),
    .strap_i          (strap),
    .core_req_valid_i (dut_if.core_req_valid),
    .core_req_ready_o (dut_if.core_req_ready),
    .core_req_i       (dut_if.core_req),
    .core_resp_valid_o(dut_if.core_resp_valid),
    .core_resp_ready_i(dut_if.core_resp_ready),
    .core_resp_o      (dut_if.core_resp),
    .axi_ar_valid_o   (dut_if.axi_ar_valid),
    .axi_ar_ready_i   (dut_if.axi_ar_ready),
    .axi_ar_o         (dut_if.axi_ar),
    .axi_r_valid_i    (dut_if.axi_r_valid),
    .axi_r_ready_o    (dut_if.axi_r_ready),
    .axi_r_i          (dut_if.axi_r),
    .up_tx_valid_o    (dut_if.up_tx_valid),
    .up_tx_flit_o     (up_tx_flit),
    .up_tx_credit_i   ('0),
    .up_rx_valid_i    (1'b0),
    .up_rx_flit_i     ('0),
    .up_rx_credit_o   (dut_if.up_rx_credit),
    .down_tx_valid_o  (dut_if.down_tx_valid),
    .down_tx_flit_o   (down_tx_flit),
    .down_tx_credit_i ('0),
    .down_rx_valid_i  ('0),
    .down_rx_flit_i   ('0),
    .down_rx_credit_o (dut_if.down_rx_credit)
  );

  tb_rules_single u_tb_rules (
    .clk(clk),
    .dut(dut_if)
  );

  // handshakes at the ports
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    core_resp_stable :
    assert property (@(posedge clk) disable iff (!dut_if.rst_n)
      dut_if.core_resp_valid[c] && !dut_if.core_resp_ready[c] |=>
        dut_if.core_resp_valid[c] && $stable(
        dut_if.core_resp[c]
    ))
    else $error("core %0d response changed before it was accepted", c);

    core_resp_known :
    assert property (@(posedge clk) disable iff (!dut_if.rst_n) !$isunknown(
        dut_if.core_resp_valid[c]
    ) && !$isunknown(
        dut_if.core_req_ready[c]
    ) && (!dut_if.core_resp_valid[c] || !$isunknown(
        dut_if.core_resp[c]
    )))
    else $error("core %0d port outputs unknown", c);

    core_req_stable :
    assert property (@(posedge clk) disable iff (!dut_if.rst_n)
      dut_if.core_req_valid[c] && !dut_if.core_req_ready[c] |=>
        dut_if.core_req_valid[c] && $stable(
        dut_if.core_req[c]
    ))
    else $error("testbench changed core %0d request before it was accepted", c);
  end

  axi_ar_stable :
  assert property (@(posedge clk) disable iff (!dut_if.rst_n)
    dut_if.axi_ar_valid && !dut_if.axi_ar_ready |=> dut_if.axi_ar_valid && $stable(
      dut_if.axi_ar
  ))
  else $error("ar changed before it was accepted");

  axi_ar_known :
  assert property (@(posedge clk) disable iff (!dut_if.rst_n) !$isunknown(
      dut_if.axi_ar_valid
  ) && !$isunknown(
      dut_if.axi_r_ready
  ) && (!dut_if.axi_ar_valid || !$isunknown(
      dut_if.axi_ar
  )))
  else $error("axi outputs unknown");

  axi_r_stable :
  assert property (@(posedge clk) disable iff (!dut_if.rst_n)
    dut_if.axi_r_valid && !dut_if.axi_r_ready |=> dut_if.axi_r_valid && $stable(
      dut_if.axi_r
  ))
  else $error("testbench changed r before it was accepted");

  // Async reset flops hold their random initial value until the first edge, because reset is
  // already low at time 0 and gives no negedge, so link outputs are checked from the second edge.
  bit after_first_edge;

  // shootdown links stay idle without a tree
  sdn_idle :
  assert property (@(posedge clk) disable iff (!after_first_edge)
    !dut_if.up_tx_valid && dut_if.down_tx_valid == '0 && dut_if.up_rx_credit == '0 &&
    dut_if.down_rx_credit == '0)
  else $error("shootdown link active in a lone instance");

  initial begin
    tb_env env;
    tb_test test;
    string name;
    longint unsigned seed;

    after_first_edge = 1'b0;
    fork
      begin
        @(posedge clk);
        @(negedge clk) after_first_edge = 1'b1;
      end
    join_none
    dut_if.rst_n = 1'b0;
    dut_if.core_req_valid = '0;
    dut_if.core_req = '0;
    dut_if.core_resp_ready = '0;
    dut_if.axi_ar_ready = 1'b0;
    dut_if.axi_r_valid = 1'b0;
    dut_if.axi_r = '0;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env  = new(dut_if, seed);
    test = create_test(name, env);
    if (test == null) begin
      $fatal(1, "unknown test %s", name);
    end

    tb_log::info($sformatf("test %s seed %0d", name, seed));
    fork
      env.run();
    join_none
    test.run(seed);

    env.sb.report();
    tb_log::info($sformatf("%0d cycles, %0d memory reads", env.cycle, env.axi.reads));
    finish_run(test.completed, name, seed);
  end

  // a hung design must still end the run
  initial begin
    int limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 20_000_000;
    repeat (limit) @(posedge clk);
    $fatal(1, "simulation stopped after %0d cycles", limit);
  end

endmodule

module tb_tree;
  import dkt_pkg::*;
  import tb_pkg::*;
  import tb_tree_pkg::*;

  localparam int HALF_PERIOD = 5;

  logic clk;

  tb_dut_if dut_if[NUM_INSTANCES] (.clk(clk));
  tb_link_if link_if[NUM_LINKS] (
    .clk  (clk),
    .rst_n(dut_if[0].rst_n)
  );

  // link ports of every instance
  logic                        up_tx_valid   [NUM_INSTANCES];
  sdn_flit_t                   up_tx_flit    [NUM_INSTANCES];
  logic      [SDN_CLASSES-1:0] up_tx_credit  [NUM_INSTANCES];
  logic                        up_rx_valid   [NUM_INSTANCES];
  sdn_flit_t                   up_rx_flit    [NUM_INSTANCES];
  logic      [SDN_CLASSES-1:0] up_rx_credit  [NUM_INSTANCES];
  logic                        down_tx_valid [NUM_INSTANCES] [NUM_CHILDREN];
  sdn_flit_t                   down_tx_flit  [NUM_INSTANCES] [NUM_CHILDREN];
  logic      [SDN_CLASSES-1:0] down_tx_credit[NUM_INSTANCES] [NUM_CHILDREN];
  logic                        down_rx_valid [NUM_INSTANCES] [NUM_CHILDREN];
  sdn_flit_t                   down_rx_flit  [NUM_INSTANCES] [NUM_CHILDREN];
  logic      [SDN_CLASSES-1:0] down_rx_credit[NUM_INSTANCES] [NUM_CHILDREN];

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  for (genvar i = 0; i < NUM_INSTANCES; i++) begin : g_instance
    strap_t strap;
    logic [NUM_CHILDREN-1:0] down_tx_valid_bits;
    sdn_flit_t [NUM_CHILDREN-1:0] down_tx_flit_bits;
    logic [NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_tx_credit_bits;
    logic [NUM_CHILDREN-1:0] down_rx_valid_bits;
    sdn_flit_t [NUM_CHILDREN-1:0] down_rx_flit_bits;
    logic [NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_rx_credit_bits;

    assign strap = '{
            instance_id: INST_W'(i),
            root: i == ROOT_INSTANCE,
            child_present: CHILD_PRESENT[i]
        };

    for (genvar k = 0; k < NUM_CHILDREN; k++) begin : g_port
      assign down_tx_valid[i][k]    = down_tx_valid_bits[k];
      assign down_tx_flit[i][k]     = down_tx_flit_bits[k];
      assign down_tx_credit_bits[k] = down_tx_credit[i][k];
      assign down_rx_valid_bits[k]  = down_rx_valid[i][k];
      assign down_rx_flit_bits[k]   = down_rx_flit[i][k];
      assign down_rx_credit[i][k]   = down_rx_credit_bits[k];
    end
    assign dut_if[i].down_tx_valid = down_tx_valid_bits;
    assign dut_if[i].down_rx_credit = down_rx_credit_bits;
    assign dut_if[i].up_tx_valid = up_tx_valid[i];
    assign dut_if[i].up_rx_credit = up_rx_credit[i];

    dkt_top dut (
      .clk_i            (clk),
      .rst_ni           (dut_if[i].rst_n),
      .strap_i          (strap),
      .core_req_valid_i (dut_if[i].core_req_valid),
      .core_req_ready_o (dut_if[i].core_req_ready),
      .core_req_i       (dut_if[i].core_req),
      .core_resp_valid_o(dut_if[i].core_resp_valid),
      .core_resp_ready_i(dut_if[i].core_resp_ready),
      .core_resp_o      (dut_if[i].core_resp),
      .axi_ar_valid_o   (dut_if[i].axi_ar_valid),
      .axi_ar_ready_i   (dut_if[i].axi_ar_ready),
      .axi_ar_o         (dut_if[i].axi_ar),
      .axi_r_valid_i    (dut_if[i].axi_r_valid),
      .axi_r_ready_o    (dut_if[i].axi_r_ready),
      .axi_r_i          (dut_if[i].axi_r),
      .up_tx_valid_o    (up_tx_valid[i]),
      .up_tx_flit_o     (up_tx_flit[i]),
      .up_tx_credit_i   (up_tx_credit[i]),
      .up_rx_valid_i    (up_rx_valid[i]),
      .up_rx_flit_i     (up_rx_flit[i]),
      .up_rx_credit_o   (up_rx_credit[i]),
      .down_tx_valid_o  (down_tx_valid_bits),
      .down_tx_flit_o   (down_tx_flit_bits),
      .down_tx_credit_i (down_tx_credit_bits),
      .down_rx_valid_i  (down_rx_valid_bits),
      .down_rx_flit_i   (down_rx_flit_bits),
      .down_rx_credit_o (down_rx_credit_bits)
    );

    // handshakes at the ports
    for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
      core_resp_stable :
      assert property (@(posedge clk) disable iff (!dut_if[i].rst_n)
        dut_if[i].core_resp_valid[c] && !dut_if[i].core_resp_ready[c] |=>
          dut_if[i].core_resp_valid[c] && $stable(
          dut_if[i].core_resp[c]
      ))
      else $error("instance %0d core %0d response changed before it was accepted", i, c);

      core_resp_known :
      assert property (@(posedge clk) disable iff (!dut_if[i].rst_n) !$isunknown(
          dut_if[i].core_resp_valid[c]
      ) && !$isunknown(
          dut_if[i].core_req_ready[c]
      ) && (!dut_if[i].core_resp_valid[c] || !$isunknown(
          dut_if[i].core_resp[c]
      )))
      else $error("instance %0d core %0d port outputs unknown", i, c);
    end

    axi_ar_stable :
    assert property (@(posedge clk) disable iff (!dut_if[i].rst_n)
      dut_if[i].axi_ar_valid && !dut_if[i].axi_ar_ready |=> dut_if[i].axi_ar_valid && $stable(
        dut_if[i].axi_ar
    ))
    else $error("instance %0d ar changed before it was accepted", i);

    link_known :
    assert property (@(posedge clk) disable iff (!dut_if[i].rst_n) !$isunknown(
        up_tx_valid[i]
    ) && !$isunknown(
        up_rx_credit[i]
    ) && !$isunknown(
        down_tx_valid_bits
    ) && !$isunknown(
        down_rx_credit_bits
    ) && (!up_tx_valid[i] || !$isunknown(
        up_tx_flit[i]
    )))
    else $error("instance %0d shootdown link outputs unknown", i);
  end

  tb_rules_tree u_tb_rules (.*);

  // parent down port to child up port, through the link interface
  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    localparam int Parent = LINK_PARENT[l];
    localparam int Port = LINK_PORT[l];
    localparam int Child = LINK_CHILD[l];

    assign link_if[l].down_valid        = down_tx_valid[Parent][Port];
    assign link_if[l].down_flit         = down_tx_flit[Parent][Port];
    assign link_if[l].down_credit_rx    = up_rx_credit[Child];
    assign up_rx_valid[Child]           = link_if[l].down_valid_rx;
    assign up_rx_flit[Child]            = link_if[l].down_flit_rx;
    assign down_tx_credit[Parent][Port] = link_if[l].down_credit_tx;

    assign link_if[l].up_valid          = up_tx_valid[Child];
    assign link_if[l].up_flit           = up_tx_flit[Child];
    assign link_if[l].up_credit_rx      = down_rx_credit[Parent][Port];
    assign down_rx_valid[Parent][Port]  = link_if[l].up_valid_rx;
    assign down_rx_flit[Parent][Port]   = link_if[l].up_flit_rx;
    assign up_tx_credit[Child]          = link_if[l].up_credit_tx;
  end

  // Async reset flops hold their random initial value until the first edge, because reset is
  // already low at time 0 and gives no negedge, so idle ports are checked from the second edge.
  bit after_first_edge;

  // ports with nothing attached
  assign up_rx_valid[ROOT_INSTANCE]  = 1'b0;
  assign up_rx_flit[ROOT_INSTANCE]   = '0;
  assign up_tx_credit[ROOT_INSTANCE] = '0;
  for (genvar i = 0; i < NUM_INSTANCES; i++) begin : g_open
    for (genvar k = 0; k < NUM_CHILDREN; k++) begin : g_port
      if (!CHILD_PRESENT[i][k]) begin : g_none
        assign down_rx_valid[i][k]  = 1'b0;
        assign down_rx_flit[i][k]   = '0;
        assign down_tx_credit[i][k] = '0;

        open_port_idle :
        assert property (@(posedge clk) disable iff (!after_first_edge)
          !down_tx_valid[i][k] && down_rx_credit[i][k] == '0)
        else $error("instance %0d down port %0d active with no child present", i, k);
      end
    end
  end

  root_up_idle :
  assert property (@(posedge clk) disable iff (!after_first_edge)
    !up_tx_valid[ROOT_INSTANCE] && up_rx_credit[ROOT_INSTANCE] == '0)
  else $error("root up port active");

  initial begin
    tb_tree_env env;
    tb_tree_test test;
    virtual tb_dut_if duts[NUM_INSTANCES];
    virtual tb_link_if links[NUM_LINKS];
    string name;
    longint unsigned seed;

    duts[0] = dut_if[0];
    duts[1] = dut_if[1];
    duts[2] = dut_if[2];
    duts[3] = dut_if[3];
    links[0] = link_if[0];
    links[1] = link_if[1];
    links[2] = link_if[2];
    after_first_edge = 1'b0;
    fork
      begin
        @(posedge clk);
        @(negedge clk) after_first_edge = 1'b1;
      end
    join_none
    foreach (duts[i]) begin
      duts[i].rst_n = 1'b0;
      duts[i].core_req_valid = '0;
      duts[i].core_req = '0;
      duts[i].core_resp_ready = '0;
      duts[i].axi_ar_ready = 1'b0;
      duts[i].axi_r_valid = 1'b0;
      duts[i].axi_r = '0;
    end

    // Every error line is shown, because a known issue is matched against all of them. A run
    // past the limit prints a line that no known issue lists, so it fails.
    tb_log::shown_limit = 10000;
    tb_arrays_limit(10000);

    if (!$value$plusargs("test=%s", name)) name = "tree_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env  = new(duts, links, seed);
    test = create_tree_test(name, env);
    if (test == null) begin
      $fatal(1, "unknown test %s", name);
    end

    tb_log::info($sformatf("test %s seed %0d", name, seed));
    fork
      env.run();
    join_none
    test.run_tree(seed);

    env.report();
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

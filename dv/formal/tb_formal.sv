module tb_formal;

  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic [1:0] in_valid;
  logic [7:0] in_data;
  logic [1:0] out_ready;
  logic [4:0] arb_req;
  logic [1:0] arb_advance;
  logic [3:0] alloc;
  logic [3:0] age_req;
  logic [12:0] reduce_in;
  logic [6:0] bank_in;
  logic bank_probe;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dkt_fifo_formal #(
    .WIDTH(8),
    .DEPTH(4)
  ) u_fifo_depth4 (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid[0]),
    .in_data_i  (in_data),
    .out_ready_i(out_ready[0])
  );

  dkt_fifo_formal #(
    .WIDTH(8),
    .DEPTH(3)
  ) u_fifo_depth3 (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid[1]),
    .in_data_i  (in_data),
    .out_ready_i(out_ready[1])
  );

  dkt_rr_arb_formal #(
    .WIDTH(4)
  ) u_arb_width4 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb_req[3:0]),
    .advance_i(arb_advance[0])
  );

  dkt_rr_arb_formal #(
    .WIDTH(5)
  ) u_arb_width5 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb_req),
    .advance_i(arb_advance[1])
  );

  dkt_age_matrix_formal #(
    .WIDTH(4)
  ) u_age_width4 (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .alloc_i(alloc),
    .req_i  (age_req)
  );

  dkt_age_matrix_formal #(
    .WIDTH(3)
  ) u_age_width3 (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .alloc_i(alloc[2:0]),
    .req_i  (age_req[2:0])
  );

  // aged implies valid, and valid implies pending
  dkt_bank_arb_formal #(
    .AGE_LIMIT(8)
  ) u_bank_arb (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .alive_i         (bank_in[0]),
    .probe_valid_i   (bank_probe),
    .fill_valid_i    (bank_in[1]),
    .scrub_valid_i   (bank_in[2]),
    .scrub_urgent_i  (bank_in[3]),
    .lookup_valid_i  (bank_in[4]),
    .lookup_aged_i   (bank_in[4] && bank_in[5]),
    .lookup_pending_i(bank_in[4] || bank_in[6])
  );

  for (genvar width = 2; width <= 13; width++) begin : g_reduce
    dkt_reduce_formal #(
      .WIDTH(width)
    ) u_reduce (
      .clk_i(clk),
      .in_i (reduce_in[width-1:0])
    );
  end

  tb_formal_units u_units ();

  tb_formal_sdn u_sdn (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  // random stimulus, requests mostly held, with reset now and then
  initial begin
    rst_n       = 1'b0;
    in_valid    = '0;
    in_data     = '0;
    out_ready   = '0;
    arb_req     = '0;
    arb_advance = '0;
    alloc       = '0;
    age_req     = '0;
    reduce_in   = '0;
    bank_in     = '0;
    bank_probe  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n       = ($urandom_range(999) != 0);
      in_valid    = 2'($urandom());
      in_data     = 8'($urandom());
      out_ready   = 2'($urandom());
      arb_req     = arb_req ^ (5'($urandom()) & 5'($urandom()) & 5'($urandom()));
      arb_advance = 2'($urandom());
      alloc       = 4'($urandom()) & 4'($urandom());
      age_req     = 4'($urandom());
      reduce_in   = (cycle % 2 == 0) ? 13'($urandom()) : 13'($urandom()) | 13'($urandom());
      bank_in     = bank_in ^ (7'($urandom()) & 7'($urandom()) & 7'($urandom()));
      bank_probe  = ($urandom_range(3) != 0);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule

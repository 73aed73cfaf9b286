module dkt_fifo_formal #(
  parameter  int WIDTH   = 3,
  parameter  int DEPTH   = 4,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             in_valid_i,
  input logic [WIDTH-1:0] in_data_i,
  input logic             out_ready_i
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic push;
  logic pop;
  logic [DEPTH-1:0][WIDTH-1:0] model_d;
  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  logic [COUNT_W-1:0] model_count_d;
  logic [COUNT_W-1:0] model_count_q;
  logic settled_q;

  dkt_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // reference queue, a shift register with the head in slot 0
  always_comb begin
    model_d       = model_q;
    model_count_d = model_count_q;
    if (pop) begin
      for (int slot = 0; slot < DEPTH - 1; slot++) begin
        model_d[slot] = model_q[slot+1];
      end
    end
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && slot == int'(model_count_q) - int'(pop)) begin
        model_d[slot] = in_data_i;
      end
    end
    model_count_d = model_count_q + COUNT_W'(push) - COUNT_W'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      settled_q     <= 1'b0;
    end else begin
      model_count_q <= model_count_d;
      settled_q     <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    model_q <= model_d;
  end

  // ready is low in the first cycle after reset by design
  InOrder :
  assert property (@(posedge clk_i) !rst_ni || !out_valid || out_data == model_q[0]);
  CountExact :
  assert property (@(posedge clk_i) !rst_ni || count == model_count_q);
  EmptyExact :
  assert property (@(posedge clk_i) !rst_ni || out_valid == (model_count_q != '0));
  FullExact :
  assert property (@(posedge clk_i) !rst_ni || !settled_q || in_ready == (model_count_q != FULL));
  NoOverflow :
  assert property (@(posedge clk_i) !rst_ni || !push || model_count_q != FULL);
  NoUnderflow :
  assert property (@(posedge clk_i) !rst_ni || !pop || model_count_q != '0);

`ifdef FORMAL
  `include "dkt_formal_start.svh"
`endif

endmodule

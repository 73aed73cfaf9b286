`include "dkt_assert.svh"

module dkt_fifo #(
  parameter  int WIDTH   = 8,
  parameter  int DEPTH   = 4,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               in_valid_i,
  output logic               in_ready_o,
  input  logic [  WIDTH-1:0] in_data_i,
  output logic               out_valid_o,
  input  logic               out_ready_i,
  output logic [  WIDTH-1:0] out_data_o,
  output logic [COUNT_W-1:0] count_o
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [PTR_W-1:0] write_ptr_d;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_d;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count_q;
  logic ready_d;
  logic ready_q;
  logic push;
  logic pop;

  if (DEPTH < 2) begin : g_depth_check
    $error("dkt_fifo needs DEPTH >= 2");
  end

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // pointers and count
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (push) begin
      write_ptr_d = (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
    end
    count_d = count_q + COUNT_W'(push) - COUNT_W'(pop);
  end

  // ready is registered so that it stays low in reset and has no path from out_ready_i
  assign ready_d = count_d != FULL;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      ready_q     <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
      ready_q     <= ready_d;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o  = ready_q;
  assign out_valid_o = count_q != '0;
  assign out_data_o  = storage_q[read_ptr_q];
  assign count_o     = count_q;

  `DKT_ASSERT(FullNotReady, count_q == FULL |-> !in_ready_o)
  `DKT_ASSERT(NoOverflow, push |-> count_q != FULL)
  `DKT_ASSERT(NoUnderflow, pop |-> count_q != '0)
  `DKT_ASSERT(PointersAgree, (count_q == '0 || count_q == FULL) == (write_ptr_q == read_ptr_q))
  `DKT_ASSERT(DataKnown, out_valid_o |-> !$isunknown(out_data_o))
  `DKT_ASSERT(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o)
  `DKT_ASSERT(DataHeld, out_valid_o && !out_ready_i |=> $stable(out_data_o))
  `DKT_ASSERT_KNOWN(ControlKnown, {in_valid_i, out_ready_i})

endmodule

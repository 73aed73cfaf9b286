module dkt_rr_arb_formal #(
  parameter  int WIDTH   = 4,
  localparam int INDEX_W = $clog2(WIDTH),
  localparam int WAIT_W  = $clog2(WIDTH + 1)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [WIDTH-1:0] req_i,
  input logic             advance_i
);

  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(WIDTH - 1);

  logic [WIDTH-1:0] grant;
  logic [INDEX_W-1:0] index;
  logic found;
  logic [WIDTH-1:0][WAIT_W-1:0] waits_d;
  logic [WIDTH-1:0][WAIT_W-1:0] waits_q;
  logic [WIDTH-1:0] waits_bounded;

  dkt_rr_arb #(
    .WIDTH(WIDTH)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .advance_i(advance_i),
    .grant_o  (grant),
    .index_o  (index),
    .found_o  (found)
  );

  // grants taken by others while a request is held, saturating one past the limit
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      waits_d[slot] = waits_q[slot];
      if (!req_i[slot] || (advance_i && grant[slot])) begin
        waits_d[slot] = '0;
      end else if (advance_i && found && waits_q[slot] <= WAIT_LIMIT) begin
        waits_d[slot] = waits_q[slot] + 1'b1;
      end
      waits_bounded[slot] = waits_q[slot] <= WAIT_LIMIT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waits_q <= '0;
    end else begin
      waits_q <= waits_d;
    end
  end

  GrantOneHot :
  assert property (@(posedge clk_i) !rst_ni || (grant & (grant - 1'b1)) == '0);
  GrantRequested :
  assert property (@(posedge clk_i) !rst_ni || (grant & ~req_i) == '0);
  FoundExact :
  assert property (@(posedge clk_i) !rst_ni || found == (req_i != '0));
  GrantWhenFound :
  assert property (@(posedge clk_i) !rst_ni || found == (grant != '0));
  IndexMatches :
  assert property (@(posedge clk_i) !rst_ni || !found || grant[index]);
  WaitBounded :
  assert property (@(posedge clk_i) !rst_ni || waits_bounded == '1);

`ifdef FORMAL
  `include "dkt_formal_start.svh"
`endif

endmodule

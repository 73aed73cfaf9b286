`include "dkt_assert.svh"

module dkt_walk_done
  import dkt_pkg::*;
  import dkt_walk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // finished walks
  input  logic          [NUM_WALKERS-1:0] result_i,
  input  logic          [NUM_WALKERS-1:0] fenced_i,
  input  walker_key_t   [NUM_WALKERS-1:0] key_i,
  input  walker_state_t [NUM_WALKERS-1:0] state_i,
  output logic          [NUM_WALKERS-1:0] taken_o,
  output logic          [NUM_WALKERS-1:0] holds_o,

  output logic       done_valid_o,
  input  logic       done_ready_i,
  output walk_done_t done_o
);

  logic [NUM_WALKERS-1:0] grant;
  logic [WALKER_W-1:0] pick;
  logic found;
  logic load;
  logic poisoned;
  logic valid_q;
  walk_done_t done_q;

  dkt_rr_arb #(
    .WIDTH(NUM_WALKERS)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (result_i),
    .advance_i(load),
    .grant_o  (grant),
    .index_o  (pick),
    .found_o  (found)
  );

  assign load = found && (!valid_q || done_ready_i);
  assign taken_o = load ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (!valid_q || done_ready_i) begin
      valid_q <= found;
    end
  end

  // a fence in the load cycle counts as well, so a result without no_fill was not covered by
  // any fence before the cycle in which it is presented
  dkt_any_match #(
    .WIDTH(NUM_WALKERS)
  ) u_poisoned (
    .in_i (grant & fenced_i),
    .any_o(poisoned)
  );

  always_ff @(posedge clk_i) begin
    if (load) begin
      done_q.walker <= pick;
      done_q.result <= walk_result(key_i[pick], state_i[pick], poisoned);
    end
  end

  always_comb begin
    holds_o = '0;
    if (valid_q) begin
      holds_o[done_q.walker] = 1'b1;
    end
  end

  assign done_valid_o = valid_q;
  assign done_o = done_q;

  `DKT_ASSERT(DoneHeld, done_valid_o && !done_ready_i |=> done_valid_o && $stable(done_o))
  `DKT_ASSERT_KNOWN(DoneValidKnown, done_valid_o)
  `DKT_ASSERT(DoneKnown, done_valid_o |-> !$isunknown(done_o))

endmodule

`include "dkt_assert.svh"

module dkt_sdn_hold
  import dkt_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    root_i,
  input logic [NUM_CHILDREN-1:0] child_present_i,
  input logic                    restart_hold_i,

  // hold messages received
  input logic [NUM_CHILDREN-1:0] child_hold_valid_i,
  input logic [NUM_CHILDREN-1:0] child_hold_i,
  input logic                    parent_hold_valid_i,
  input logic                    parent_hold_i,

  // hold messages sent
  output logic                    up_valid_o,
  input  logic                    up_ready_i,
  output logic                    up_hold_o,
  output logic [NUM_CHILDREN-1:0] down_valid_o,
  input  logic [NUM_CHILDREN-1:0] down_ready_i,
  output logic                    down_hold_o,

  // new fences withheld
  output logic hold_o
);

  logic [NUM_CHILDREN-1:0] child_hold_q;
  logic parent_hold_q;
  logic up_sent_q;
  logic [NUM_CHILDREN-1:0] down_sent_q;
  logic subtree_hold;
  logic tree_hold;

  // subtree toward the parent, whole tree toward the children
  assign subtree_hold = restart_hold_i || (child_hold_q & child_present_i) != '0;
  assign tree_hold = root_i ? subtree_hold : parent_hold_q;

  assign up_valid_o = !root_i && subtree_hold != up_sent_q;
  assign up_hold_o = subtree_hold;
  assign down_valid_o = child_present_i & (down_sent_q ^ {NUM_CHILDREN{tree_hold}});
  assign down_hold_o = tree_hold;

  assign hold_o = subtree_hold || (!root_i && parent_hold_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      child_hold_q  <= '0;
      parent_hold_q <= 1'b0;
      up_sent_q     <= 1'b0;
      down_sent_q   <= '0;
    end else begin
      for (int child = 0; child < NUM_CHILDREN; child++) begin
        if (child_hold_valid_i[child]) begin
          child_hold_q[child] <= child_hold_i[child];
        end
        if (down_valid_o[child] && down_ready_i[child]) begin
          down_sent_q[child] <= tree_hold;
        end
      end
      if (parent_hold_valid_i) begin
        parent_hold_q <= parent_hold_i;
      end
      if (up_valid_o && up_ready_i) begin
        up_sent_q <= subtree_hold;
      end
    end
  end

  // every hold message is a change
  for (genvar child = 0; child < NUM_CHILDREN; child++) begin : g_check
    `DKT_ASSERT(ChildHoldChanges,
                !child_hold_valid_i[child] || child_hold_i[child] != child_hold_q[child])
  end
  `DKT_ASSERT(ParentHoldChanges, !parent_hold_valid_i || parent_hold_i != parent_hold_q)
  `DKT_ASSERT(NoParentHoldAtRoot, !(root_i && parent_hold_valid_i))
  `DKT_ASSERT_KNOWN(RestartHoldKnown, restart_hold_i)

endmodule

`include "dkt_assert.svh"

module dkt_l1_context
  import dkt_pkg::*;
  import dkt_l1_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // context compare of the first stage
  input  logic      lookup_valid_i,
  input  ctx_key_t  lookup_key_i,
  input  logic      resolve_allowed_i,
  output logic      lookup_match_o,
  output ctx_bind_t lookup_bind_o,

  // resolve through dkt_ctx
  output logic      resolve_valid_o,
  input  logic      resolve_ready_i,
  output ctx_key_t  resolve_key_o,
  input  logic      resolve_done_i,
  input  ctx_bind_t resolve_bind_i,

  // current contexts
  output logic      [NUM_CUR-1:0] cur_valid_o,
  output ctx_bind_t [NUM_CUR-1:0] cur_bind_o,
  output logic      [NUM_CUR-1:0] flush_o,
  output logic      [NUM_CUR-1:0] flush_global_o,
  output logic                    rebind_o,
  output ctx_ref_t  [NUM_CUR-1:0] cur_ref_o
);

  resolve_state_e               state_d;
  resolve_state_e               state_q;
  logic           [NUM_CUR-1:0] cur_valid_q;
  ctx_key_t       [NUM_CUR-1:0] cur_key_q;
  ctx_bind_t      [NUM_CUR-1:0] cur_bind_q;
  logic                         virt;

  assign virt = lookup_key_i.virt;
  assign lookup_match_o = cur_valid_q[virt] && cur_key_q[virt] == lookup_key_i;
  assign lookup_bind_o = cur_bind_q[virt];

  // resolve sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RESOLVE_IDLE: begin
        if (lookup_valid_i && !lookup_match_o && resolve_allowed_i) begin
          state_d = RESOLVE_REQ;
        end
      end
      RESOLVE_REQ: begin
        if (resolve_ready_i) begin
          state_d = RESOLVE_WAIT;
        end
      end
      RESOLVE_WAIT: begin
        if (resolve_done_i) begin
          state_d = RESOLVE_IDLE;
        end
      end
    endcase
  end

  // the key comes straight from the first stage, which holds while the resolve runs
  assign resolve_valid_o = state_q == RESOLVE_REQ;
  assign resolve_key_o = lookup_key_i;
  assign rebind_o = state_q == RESOLVE_WAIT && resolve_done_i;

  // entries of a replaced context go, global ones stay while the vmid index is kept
  assign flush_o = rebind_o ? NUM_CUR'(1) << virt : '0;

  for (genvar cur = 0; cur < NUM_CUR; cur++) begin : g_cur
    assign flush_global_o[cur] = flush_o[cur]
                              && (!cur_valid_q[cur]
                              || cur_bind_q[cur].vmid_idx != resolve_bind_i.vmid_idx);
    assign cur_ref_o[cur].valid = cur_valid_q[cur];
    assign cur_ref_o[cur].vmid_idx = cur_bind_q[cur].vmid_idx;
    assign cur_ref_o[cur].ctx_idx = cur_bind_q[cur].ctx_idx;
  end

  assign cur_valid_o = cur_valid_q;
  assign cur_bind_o  = cur_bind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RESOLVE_IDLE;
      cur_valid_q <= '0;
      cur_key_q   <= '0;
      cur_bind_q  <= '0;
    end else begin
      state_q <= state_d;
      if (rebind_o) begin
        cur_valid_q[virt] <= 1'b1;
        cur_key_q[virt]   <= lookup_key_i;
        cur_bind_q[virt]  <= resolve_bind_i;
      end
    end
  end

  `DKT_ASSERT(DoneOnlyWhenWaiting, resolve_done_i |-> state_q == RESOLVE_WAIT)
  `DKT_ASSERT(ResolveHeld, resolve_valid_o && !resolve_ready_i |=> resolve_valid_o && $stable
                           (resolve_key_o))
  `DKT_ASSERT(RequestHeldWhileResolving,
              state_q != RESOLVE_IDLE |-> lookup_valid_i && !lookup_match_o)
  `DKT_ASSERT_KNOWN(ResolveValidKnown, resolve_valid_o)
  `DKT_ASSERT(ResolveKeyKnown, resolve_valid_o |-> !$isunknown(resolve_key_o))
  `DKT_ASSERT_KNOWN(CurRefKnown, cur_ref_o)
  `DKT_ASSERT_KNOWN(DoneKnown, resolve_done_i)
  `DKT_ASSERT(BindKnown, resolve_done_i |-> !$isunknown(resolve_bind_i))

endmodule

`include "dkt_assert.svh"

module dkt_l2
  import dkt_pkg::*;
  import dkt_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // lookups from the slices
  input  logic     [NUM_CORES-1:0] req_valid_i,
  output logic     [NUM_CORES-1:0] req_ready_o,
  input  l2_req_t  [NUM_CORES-1:0] req_i,
  output logic     [NUM_CORES-1:0] resp_valid_o,
  output l2_resp_t [NUM_CORES-1:0] resp_o,

  // misses to the walk scheduler
  output logic      [MISS_LANES-1:0] miss_valid_o,
  input  logic      [MISS_LANES-1:0] miss_ready_i,
  output miss_req_t [MISS_LANES-1:0] miss_o,

  // walker commits
  input  logic          fill_valid_i,
  output logic          fill_ready_o,
  input  l2_fill_t      fill_i,
  output logic          fill_note_valid_o,
  output l2_fill_note_t fill_note_o,

  // contexts and fences, the g-stage epochs, size bits and kill flag belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  input  ctx_state_t ctx_state_i,
  input  ctx_kill_t  kill_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  va_probe_t  va_probe_i,
  output logic       probe_ready_o,
  output logic       probe_done_o,

  // scrubber
  input  logic    [L2_BANKS-1:0] scrub_valid_i,
  output logic    [L2_BANKS-1:0] scrub_ready_o,
  input  l2_set_t [L2_BANKS-1:0] scrub_set_i,
  input  logic                   scrub_urgent_i
);

  logic alive_q;
  ctx_select_t kill_select;
  ctx_select_t probe_select;

  // front end
  logic [NUM_CORES-1:0] accept;
  l2_accept_t [NUM_CORES-1:0] accept_info;
  logic [L2_BANKS-1:0][NUM_CORES-1:0] lookup_valid;
  l2_lookup_t [L2_BANKS-1:0][NUM_CORES-1:0] lookup;
  logic [L2_BANKS-1:0][NUM_CORES-1:0] lookup_grant;

  // results
  logic [L2_BANKS-1:0] bank_result_valid;
  l2_result_t [L2_BANKS-1:0] bank_result;
  logic [NUM_CORES-1:0] huge_result_valid;
  huge_result_t [NUM_CORES-1:0] huge_result;

  // probes
  logic [PROBE_DEPTH-1:0] ring_valid;
  l2_probe_t [PROBE_DEPTH-1:0] ring;
  logic [L2_BANKS-1:0] probe_valid;
  l2_probe_ref_t [L2_BANKS-1:0] probe_ref;
  logic [L2_BANKS-1:0] probe_pop;
  logic [L2_BANKS-1:0] probe_finish;
  logic [L2_BANKS-1:0][PROBE_INDEX_W-1:0] probe_finish_index;

  // fills
  logic fill_accept;
  logic fill_valid_q;
  l2_fill_t fill_q;
  logic fill_doomed_q;
  logic fill_doomed_now;
  logic fill_fenced;
  logic incoming_live;
  logic incoming_fenced;
  logic fill_huge_q;
  l2_bank_t fill_bank_q;
  logic [L2_BANKS-1:0] fill_idle;
  logic [L2_BANKS-1:0] bank_fill_valid;
  logic fill_leaves;
  l2_fill_op_t fill_op;

  if (L2_BANKS != 4 || L2_SETS != 128) begin : g_geometry_check
    $error("dkt_l2 bank and set functions assume four banks of 128 sets");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign kill_select.valid = kill_i.valid;
  assign kill_select.vmid_mask = kill_i.vmid_mask;
  assign kill_select.ctx_mask = kill_i.ctx_mask;
  assign probe_select.valid = va_probe_i.valid;
  assign probe_select.vmid_mask = va_probe_i.vmid_mask;
  assign probe_select.ctx_mask = va_probe_i.ctx_mask;

  dkt_l2_front u_front (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid_i),
    .req_ready_o   (req_ready_o),
    .req_i         (req_i),
    .accept_o      (accept),
    .accept_info_o (accept_info),
    .lookup_valid_o(lookup_valid),
    .lookup_o      (lookup),
    .lookup_grant_i(lookup_grant),
    .vs_epoch_i    (ctx_state_i.vs_epoch),
    .ctx_epoch_i   (ctx_state_i.ctx_epoch),
    .kill_i        (kill_select)
  );

  // fill input register, doomed by any kill or probe of its context from acceptance on
  assign fill_ready_o = alive_q && (!fill_valid_q || fill_leaves);
  assign fill_accept = fill_valid_i && fill_ready_o;
  assign fill_leaves = fill_valid_q && (fill_huge_q || fill_doomed_q || fill_idle[fill_bank_q]);
  assign fill_fenced = context_hit(
      kill_select, fill_q.vmid_idx, fill_q.ctx_idx
  ) || context_hit(
      probe_select, fill_q.vmid_idx, fill_q.ctx_idx
  );
  assign fill_doomed_now = fill_doomed_q || fill_fenced;

  assign incoming_live = epochs_current(
      ctx_state_i.vs_epoch,
      ctx_state_i.ctx_epoch,
      fill_i.vmid_idx,
      fill_i.ctx_idx,
      fill_i.data.global_map,
      fill_i.epoch
  );
  assign incoming_fenced = context_hit(
      kill_select, fill_i.vmid_idx, fill_i.ctx_idx
  ) || context_hit(
      probe_select, fill_i.vmid_idx, fill_i.ctx_idx
  );
  assign fill_op.fill = fill_q;
  assign fill_op.doomed = fill_doomed_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q  <= 1'b0;
      fill_doomed_q <= 1'b0;
    end else if (fill_accept) begin
      fill_valid_q  <= 1'b1;
      fill_doomed_q <= !incoming_live || incoming_fenced;
    end else begin
      fill_valid_q  <= fill_valid_q && !fill_leaves;
      fill_doomed_q <= fill_doomed_now;
    end
  end

  // the bank is placed at acceptance to keep the hash off fill_ready_o
  always_ff @(posedge clk_i) begin
    if (fill_accept) begin
      fill_q <= fill_i;
      fill_huge_q <= fill_i.data.size == SIZE_1G;
      fill_bank_q <= l2_place(fill_i.vpn, fill_i.data.size).bank;
    end
  end

  // the note marks the epochs used as soon as an sram-bound fill is accepted
  always_comb begin
    fill_note_valid_o = fill_accept && fill_i.data.size != SIZE_1G;
    fill_note_o.vmid_idx = fill_i.vmid_idx;
    fill_note_o.ctx_idx = fill_i.ctx_idx;
    fill_note_o.global_map = fill_i.data.global_map;
    fill_note_o.size = fill_i.data.size;
    fill_note_o.epoch = fill_i.epoch;
  end

  dkt_l2_probe u_probe (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .va_probe_i         (va_probe_i),
    .probe_ready_o      (probe_ready_o),
    .probe_done_o       (probe_done_o),
    .ring_valid_o       (ring_valid),
    .ring_o             (ring),
    .bank_valid_o       (probe_valid),
    .bank_ref_o         (probe_ref),
    .bank_pop_i         (probe_pop),
    .bank_finish_i      (probe_finish),
    .bank_finish_index_i(probe_finish_index)
  );

  for (genvar bank = 0; bank < L2_BANKS; bank++) begin : g_bank
    assign bank_fill_valid[bank] = fill_valid_q && !fill_huge_q && !fill_doomed_q &&
        fill_bank_q == l2_bank_t'(bank) && fill_idle[bank];

    dkt_l2_bank u_bank (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lookup_valid_i      (lookup_valid[bank]),
      .lookup_i            (lookup[bank]),
      .lookup_grant_o      (lookup_grant[bank]),
      .result_valid_o      (bank_result_valid[bank]),
      .result_o            (bank_result[bank]),
      .fill_valid_i        (bank_fill_valid[bank]),
      .fill_i              (fill_op),
      .fill_idle_o         (fill_idle[bank]),
      .probe_valid_i       (probe_valid[bank]),
      .probe_ref_i         (probe_ref[bank]),
      .probe_pop_o         (probe_pop[bank]),
      .probe_finish_o      (probe_finish[bank]),
      .probe_finish_index_o(probe_finish_index[bank]),
      .ring_valid_i        (ring_valid),
      .ring_i              (ring),
      .vs_epoch_i          (ctx_state_i.vs_epoch),
      .ctx_epoch_i         (ctx_state_i.ctx_epoch),
      .kill_i              (kill_select),
      .probe_ctx_i         (probe_select),
      .scrub_valid_i       (scrub_valid_i[bank]),
      .scrub_ready_o       (scrub_ready_o[bank]),
      .scrub_set_i         (scrub_set_i[bank]),
      .scrub_urgent_i      (scrub_urgent_i)
    );
  end

  dkt_l2_huge u_huge (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .accept_i      (accept),
    .accept_info_i (accept_info),
    .result_valid_o(huge_result_valid),
    .result_o      (huge_result),
    .fill_valid_i  (fill_valid_q && fill_huge_q),
    .fill_i        (fill_op),
    .vs_epoch_i    (ctx_state_i.vs_epoch),
    .ctx_epoch_i   (ctx_state_i.ctx_epoch),
    .kill_i        (kill_select),
    .va_probe_i    (va_probe_i)
  );

  dkt_l2_collect u_collect (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .accept_i     (accept),
    .accept_info_i(accept_info),
    .bank_valid_i (bank_result_valid),
    .bank_result_i(bank_result),
    .huge_valid_i (huge_result_valid),
    .huge_result_i(huge_result),
    .resp_valid_o (resp_valid_o),
    .resp_o       (resp_o),
    .miss_valid_o (miss_valid_o),
    .miss_ready_i (miss_ready_i),
    .miss_o       (miss_o)
  );

  // a poisoned walker may withdraw a waiting fill, so only a fill still offered must hold
  `DKT_ASSUME(FillHeld, !($past(fill_valid_i && !fill_ready_o) && fill_valid_i) || $stable(fill_i))
  `DKT_ASSERT(FillBankHeld, fill_valid_q |-> fill_bank_q == l2_place(fill_q.vpn, fill_q.data.size
                            ).bank)
  `DKT_ASSERT(FillHugeHeld, fill_valid_q |-> fill_huge_q == (fill_q.data.size == SIZE_1G))
  `DKT_ASSUME(FillSizeStored,
              fill_valid_i |-> fill_i.data.size inside {SIZE_4K, SIZE_64K, SIZE_2M, SIZE_1G})
  `DKT_ASSUME(ProbeAllowed, va_probe_i.valid |-> $past(probe_ready_o, 2))
  `DKT_ASSERT_KNOWN(ReadyKnown, {req_ready_o, fill_ready_o, probe_ready_o, scrub_ready_o})
  `DKT_ASSERT_KNOWN(ValidKnown, {resp_valid_o, miss_valid_o, fill_note_valid_o, probe_done_o})
  `DKT_ASSERT(FillNoteKnown, fill_note_valid_o |-> !$isunknown(fill_note_o))
  `DKT_ASSERT_KNOWN(InputValidKnown, {req_valid_i, fill_valid_i, kill_i.valid, va_probe_i.valid,
                                      scrub_valid_i})

endmodule

`include "dkt_assert.svh"

module dkt_walk_commit
  import dkt_pkg::*;
  import dkt_pte_pkg::*;
  import dkt_walk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // walkers waiting to commit
  input  logic          [NUM_WALKERS-1:0] commit_i,
  output logic          [NUM_WALKERS-1:0] taken_o,
  output logic          [NUM_WALKERS-1:0] busy_o,
  input  walker_key_t   [NUM_WALKERS-1:0] key_i,
  input  walker_state_t [NUM_WALKERS-1:0] state_i,
  input  logic          [NUM_WALKERS-1:0] poisoned_i,

  // fill log write
  input logic                           log_valid_i,
  input logic         [   WALKER_W-1:0] log_walker_i,
  input logic         [LOG_INDEX_W-1:0] log_index_i,
  input fill_record_t                   log_record_i,

  output logic        vswc_fill_valid_o,
  input  logic        vswc_fill_ready_i,
  output vswc_fill_t  vswc_fill_o,
  output logic        gtlb_fill_valid_o,
  input  logic        gtlb_fill_ready_i,
  output gtlb_fill_t  gtlb_fill_o,
  output logic        gwc_fill_valid_o,
  input  logic        gwc_fill_ready_i,
  output gwc_fill_t   gwc_fill_o,
  output logic        l2_fill_valid_o,
  input  logic        l2_fill_ready_i,
  output l2_fill_t    l2_fill_o,
  output logic        split_valid_o,
  output split_note_t split_o
);

  typedef enum logic [1:0] {
    COMMIT_IDLE = 2'd0,
    COMMIT_READ = 2'd1,
    COMMIT_RECORD = 2'd2,
    COMMIT_L2 = 2'd3
  } commit_phase_e;

  fill_record_t [NUM_WALKERS-1:0][LOG_DEPTH-1:0] log_q;

  commit_phase_e phase_d;
  commit_phase_e phase_q;
  logic [WALKER_W-1:0] walker_d;
  logic [WALKER_W-1:0] walker_q;
  logic [LOG_COUNT_W-1:0] index_d;
  logic [LOG_COUNT_W-1:0] index_q;
  logic vswc_pending_d;
  logic vswc_pending_q;
  logic gtlb_pending_d;
  logic gtlb_pending_q;
  logic gwc_pending_d;
  logic gwc_pending_q;
  logic l2_pending_d;
  logic l2_pending_q;
  logic split_valid_d;
  logic split_valid_q;
  split_note_t split_d;
  split_note_t split_q;
  vswc_fill_t vswc_fill_q;
  gtlb_fill_t gtlb_fill_q;
  gwc_fill_t gwc_fill_q;
  l2_fill_t l2_fill_q;
  logic load_record;
  logic load_l2;
  page_size_e stored;

  logic [NUM_WALKERS-1:0] grant;
  logic [WALKER_W-1:0] pick;
  logic found;
  logic start;

  // fills name the walk by page and indices, the roots are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  walker_key_t key;
  /* verilator lint_on UNUSEDSIGNAL */
  walker_state_t state;
  fill_record_t record;
  logic abort;
  logic vswc_fire;
  logic gtlb_fire;
  logic gwc_fire;
  logic l2_fire;
  logic record_done;

  // fill log
  always_ff @(posedge clk_i) begin
    if (log_valid_i) begin
      log_q[log_walker_i][log_index_i] <= log_record_i;
    end
  end

  // walker selection
  assign start = phase_q == COMMIT_IDLE && found;

  dkt_rr_arb #(
    .WIDTH(NUM_WALKERS)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (commit_i),
    .advance_i(start),
    .grant_o  (grant),
    .index_o  (pick),
    .found_o  (found)
  );

  assign taken_o = start ? grant : '0;
  assign key = key_i[walker_q];
  assign state = state_i[walker_q];
  assign record = log_q[walker_q][LOG_INDEX_W'(index_q)];

  // a fence that reaches the walker stops the rest of its commit
  assign abort = phase_q != COMMIT_IDLE && poisoned_i[walker_q];

  assign vswc_fire = vswc_fill_valid_o && vswc_fill_ready_i;
  assign gtlb_fire = gtlb_fill_valid_o && gtlb_fill_ready_i;
  assign gwc_fire = gwc_fill_valid_o && gwc_fill_ready_i;
  assign l2_fire = l2_fill_valid_o && l2_fill_ready_i;
  assign record_done = (!vswc_pending_q || vswc_fire) && (!gtlb_pending_q || gtlb_fire)
                    && (!gwc_pending_q || gwc_fire);

  // sequencing
  always_comb begin
    phase_d = phase_q;
    walker_d = walker_q;
    index_d = index_q;
    vswc_pending_d = vswc_pending_q && !vswc_fire;
    gtlb_pending_d = gtlb_pending_q && !gtlb_fire;
    gwc_pending_d = gwc_pending_q && !gwc_fire;
    l2_pending_d = l2_pending_q && !l2_fire;
    load_record = 1'b0;
    load_l2 = 1'b0;
    split_valid_d = 1'b0;
    split_d = '0;
    split_d.vmid_idx = key.vmid_idx;
    split_d.ctx_idx = key.ctx_idx;
    split_d.global_map = state.global_map;

    unique case (phase_q)
      COMMIT_IDLE: begin
        if (start) begin
          phase_d  = COMMIT_READ;
          walker_d = pick;
          index_d  = '0;
        end
      end

      COMMIT_READ: begin
        if (index_q == state.log_count) begin
          load_l2 = 1'b1;
          l2_pending_d = 1'b1;
          phase_d = COMMIT_L2;
          // the split bit is set as the fill is offered, so no fence can slip in between
          split_valid_d = state.size != state.vs_size;
          split_d.vs_split = 1'b1;
        end else begin
          load_record = 1'b1;
          vswc_pending_d = record.vs_table;
          gtlb_pending_d = record.g_leaf;
          gwc_pending_d = record.g_table;
          phase_d = COMMIT_RECORD;
          split_valid_d = record.g_leaf && record.g_size == SIZE_512G;
          split_d.g_split = 1'b1;
          split_d.global_map = 1'b0;
        end
      end

      COMMIT_RECORD: begin
        if (record_done) begin
          index_d = index_q + 1'b1;
          phase_d = COMMIT_READ;
        end
      end

      // l2 fill
      default: begin
        if (l2_fire) begin
          phase_d = COMMIT_IDLE;
        end
      end
    endcase

    if (abort) begin
      phase_d = COMMIT_IDLE;
      vswc_pending_d = 1'b0;
      gtlb_pending_d = 1'b0;
      gwc_pending_d = 1'b0;
      l2_pending_d = 1'b0;
      split_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= COMMIT_IDLE;
      walker_q <= '0;
      index_q <= '0;
      vswc_pending_q <= 1'b0;
      gtlb_pending_q <= 1'b0;
      gwc_pending_q <= 1'b0;
      l2_pending_q <= 1'b0;
      split_valid_q <= 1'b0;
      split_q <= '0;
    end else begin
      phase_q <= phase_d;
      walker_q <= walker_d;
      index_q <= index_d;
      vswc_pending_q <= vswc_pending_d;
      gtlb_pending_q <= gtlb_pending_d;
      gwc_pending_q <= gwc_pending_d;
      l2_pending_q <= l2_pending_d;
      split_valid_q <= split_valid_d;
      split_q <= split_d;
    end
  end

  // fill payloads, a 512G g leaf is kept as 1G
  assign stored = record.g_size == SIZE_512G ? SIZE_1G : record.g_size;

  always_ff @(posedge clk_i) begin
    if (load_record) begin
      vswc_fill_q.vmid_idx <= key.vmid_idx;
      vswc_fill_q.ctx_idx <= key.ctx_idx;
      vswc_fill_q.epoch <= state.epoch;
      vswc_fill_q.vpn <= key.vpn & table_span_mask(record.vs_level);
      vswc_fill_q.level <= record.vs_level;
      vswc_fill_q.table_ppn <= record.host_ppn;
      vswc_fill_q.global_map <= record.global_map;

      gtlb_fill_q.vmid_idx <= key.vmid_idx;
      gtlb_fill_q.g_epoch <= state.g_epoch;
      gtlb_fill_q.gppn <= record.gppn & size_mask(stored);
      gtlb_fill_q.size <= stored;
      gtlb_fill_q.ppn <= page_base(record.host_ppn, stored);
      gtlb_fill_q.perm <= record.g_perm;
      gtlb_fill_q.pbmt <= record.g_pbmt;

      gwc_fill_q.vmid_idx <= key.vmid_idx;
      gwc_fill_q.g_epoch <= state.g_epoch;
      gwc_fill_q.gppn <= record.gppn & table_span_mask(record.g_level);
      gwc_fill_q.level <= record.g_level;
      gwc_fill_q.table_ppn <= record.g_table_ppn;
    end
    if (load_l2) begin
      l2_fill_q.vpn <= key.vpn & size_mask(state.size);
      l2_fill_q.vmid_idx <= key.vmid_idx;
      l2_fill_q.ctx_idx <= key.ctx_idx;
      l2_fill_q.epoch <= state.epoch;
      l2_fill_q.data <= walk_data(state);
    end
  end

  // a poisoned walker offers nothing, even a fill already on the port
  assign vswc_fill_valid_o = vswc_pending_q && !abort;
  assign gtlb_fill_valid_o = gtlb_pending_q && !abort;
  assign gwc_fill_valid_o = gwc_pending_q && !abort;
  assign l2_fill_valid_o = l2_pending_q && !abort;
  assign vswc_fill_o = vswc_fill_q;
  assign gtlb_fill_o = gtlb_fill_q;
  assign gwc_fill_o = gwc_fill_q;
  assign l2_fill_o = l2_fill_q;
  assign split_valid_o = split_valid_q;
  assign split_o = split_q;

  always_comb begin
    busy_o = '0;
    if (phase_q != COMMIT_IDLE) begin
      busy_o[walker_q] = 1'b1;
    end
  end

  `DKT_ASSERT(CommitOnlyFaultFree, phase_q != COMMIT_IDLE |-> state.fault_point == FAULT_AT_NONE)
  `DKT_ASSERT(NoVswcFillFromPoisoned, vswc_fill_valid_o |-> !poisoned_i[walker_q])
  `DKT_ASSERT(NoGtlbFillFromPoisoned, gtlb_fill_valid_o |-> !poisoned_i[walker_q])
  `DKT_ASSERT(NoGwcFillFromPoisoned, gwc_fill_valid_o |-> !poisoned_i[walker_q])
  `DKT_ASSERT(NoL2FillFromPoisoned, l2_fill_valid_o |-> !poisoned_i[walker_q])
  // an abort may withdraw a fill, but no payload changes while it waits for ready
  `DKT_ASSERT(VswcFillHeld, vswc_fill_valid_o && !vswc_fill_ready_i |=> $stable(vswc_fill_o))
  `DKT_ASSERT(GtlbFillHeld, gtlb_fill_valid_o && !gtlb_fill_ready_i |=> $stable(gtlb_fill_o))
  `DKT_ASSERT(GwcFillHeld, gwc_fill_valid_o && !gwc_fill_ready_i |=> $stable(gwc_fill_o))
  `DKT_ASSERT(L2FillHeld, l2_fill_valid_o && !l2_fill_ready_i |=> $stable(l2_fill_o))
  `DKT_ASSERT(FillsOnlyWhileCommitting,
              (vswc_pending_q || gtlb_pending_q || gwc_pending_q) |-> phase_q == COMMIT_RECORD)
  `DKT_ASSERT(L2OnlyAtEnd, l2_pending_q |-> phase_q == COMMIT_L2)
  `DKT_ASSERT(CommitRequestNotHeld, (commit_i & busy_o) == '0)
  `DKT_ASSERT(LogWriteNotCommitting, log_valid_i |-> !busy_o[log_walker_i])
  `DKT_ASSERT(LogIndexInRange, log_valid_i |-> log_index_i < LOG_INDEX_W'(LOG_DEPTH))
  `DKT_ASSERT(RecordIndexInRange, phase_q == COMMIT_READ |-> index_q <= state.log_count)

endmodule

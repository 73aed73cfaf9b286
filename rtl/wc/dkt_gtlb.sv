`include "dkt_assert.svh"

module dkt_gtlb
  import dkt_pkg::*;
  import dkt_wc_pkg::*;
  import dkt_gtlb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic         req_valid_i,
  output logic         req_ready_o,
  input  gtlb_req_t    req_i,
  output logic         resp_valid_o,
  output gtlb_resp_t   resp_o,
  input  logic         fill_valid_i,
  output logic         fill_ready_o,
  input  gtlb_fill_t   fill_i,
  input  logic         gwc_fill_valid_i,
  output logic         gwc_fill_ready_o,
  input  gwc_fill_t    gwc_fill_i,
  output logic         fill_note_valid_o,
  output g_fill_note_t fill_note_o,

  input  ctx_state_t ctx_state_i,
  input  ctx_kill_t  kill_i,
  input  gpa_probe_t gpa_probe_i,
  output logic       probe_ready_o,
  output logic       probe_done_o,

  input  logic      scrub_valid_i,
  output logic      scrub_ready_o,
  input  gtlb_set_t scrub_set_i,
  input  logic      scrub_urgent_i
);

  localparam int unsigned SLOT_INDEX_W = $clog2(LOOKUP_SLOTS);
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);

  logic alive_q;

  // plru_victim and plru_touch walk a three-bit tree
  if (GTLB_WAYS != 4) begin : g_ways_check
    $error("dkt_gtlb needs GTLB_WAYS == 4");
  end

  // probe queue
  logic probe_read;
  gtlb_set_t probe_set;
  logic [GPPN_W-1:0] probe_gppn;
  logic [VMID_ENTRIES-1:0] probe_vmids;
  logic [VMID_ENTRIES-1:0] hold;
  logic [PROBE_QUERIES-1:0][VMID_IDX_W-1:0] query_vmid;
  logic [PROBE_QUERIES-1:0][GPPN_W-1:0] query_gppn;
  logic [PROBE_QUERIES-1:0][GPPN_W-1:0] query_mask;
  logic [PROBE_QUERIES-1:0] query_covered;

  // lookup slots
  logic [LOOKUP_SLOTS-1:0] slot_valid_d;
  logic [LOOKUP_SLOTS-1:0] slot_valid_q;
  logic [LOOKUP_SLOTS-1:0] slot_fresh_d;
  logic [LOOKUP_SLOTS-1:0] slot_fresh_q;
  size_mask_t [LOOKUP_SLOTS-1:0] slot_left_d;
  size_mask_t [LOOKUP_SLOTS-1:0] slot_left_q;
  gtlb_req_t [LOOKUP_SLOTS-1:0] slot_req_q;
  logic [LOOKUP_SLOTS-1:0] slot_issuable;
  logic [LOOKUP_SLOTS-1:0] unused_slot_oldest;
  logic [SLOT_INDEX_W-1:0] slot_pick;
  logic slot_found;
  logic [LOOKUP_SLOTS-1:0] slot_alloc;
  logic [LOOKUP_SLOTS-1:0] unused_free_grant;
  logic [SLOT_INDEX_W-1:0] free_slot;
  logic free_found;
  logic req_ready_q;
  logic req_take;

  // lookup issue
  logic issue_from_slot;
  logic issue_from_req;
  logic [VMID_IDX_W-1:0] issue_vmid;
  logic [GPPN_W-1:0] issue_gppn;
  size_mask_t issue_sizes;
  size_mask_t issue_first;
  logic [NUM_G_SIZES-1:0] unused_issue_grant;
  logic [1:0] issue_size;
  logic issue_reads;
  logic issue_fire;
  logic [SLOT_INDEX_W-1:0] issue_slot;
  logic slot_wants_ram;
  logic req_wants_ram;

  // fill engine
  gtlb_entry_t fill_entry;
  gtlb_set_t fill_set;
  gtlb_way_t fill_way;
  gtlb_way_t plru_way;
  gtlb_way_t fill_victim;
  logic fill_request;
  logic fill_write;
  logic fill_write_ok;
  logic write_commit;

  // arbitration
  logic [AGE_W-1:0] lookup_age_q;
  logic lookup_aged;
  logic lookup_wants_ram;
  logic lookup_pending;
  logic fill_grant;
  logic probe_grant;
  logic scrub_grant;
  logic lookup_grant;
  gtlb_op_e op;
  gtlb_set_t set;

  // sram and compare stage
  logic [GTLB_WAYS-1:0] ram_enable;
  gtlb_entry_t [GTLB_WAYS-1:0] ram_rdata;
  gtlb_op_e compare_op_q;
  gtlb_set_t compare_set_q;
  logic look_valid_d;
  logic look_valid_q;
  logic [SLOT_INDEX_W-1:0] look_slot_q;
  logic [1:0] look_size_q;
  logic look_last_q;
  logic look_read_q;
  logic [GTLB_SETS-1:0][GTLB_WAYS-1:0] valid_d;
  logic [GTLB_SETS-1:0][GTLB_WAYS-1:0] valid_q;
  gtlb_plru_t [GTLB_SETS-1:0] plru_d;
  gtlb_plru_t [GTLB_SETS-1:0] plru_q;

  // compare
  gtlb_req_t look;
  logic [GTLB_WAYS-1:0] set_valid;
  logic [GTLB_WAYS-1:0] live;
  logic [GTLB_WAYS-1:0] hit;
  logic [GTLB_WAYS-1:0] same_key;
  logic [GTLB_WAYS-1:0] free;
  logic [GTLB_WAYS-1:0] clear_mask;
  logic [GTLB_WAYS-1:0] unused_same_grant;
  logic [GTLB_WAYS-1:0] unused_hit_grant;
  logic [GTLB_WAYS-1:0] unused_free_way_grant;
  gtlb_way_t same_way;
  gtlb_way_t hit_way;
  gtlb_way_t free_way;
  logic same_found;
  logic hit_found;
  logic free_way_found;
  logic look_fenced;
  logic look_killed;
  logic look_hit;
  logic look_respond;
  gwc_result_t walk_cache;
  logic resp_valid_q;
  gtlb_resp_t resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  dkt_gtlb_probe u_probe (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alive_i        (alive_q),
    .probe_i        (gpa_probe_i),
    .g_sizes_i      (ctx_state_i.g_sizes),
    .ready_o        (probe_ready_o),
    .done_o         (probe_done_o),
    .read_valid_o   (probe_read),
    .read_set_o     (probe_set),
    .read_taken_i   (op == OP_PROBE),
    .head_gppn_o    (probe_gppn),
    .head_vmids_o   (probe_vmids),
    .hold_o         (hold),
    .query_vmid_i   (query_vmid),
    .query_gppn_i   (query_gppn),
    .query_mask_i   (query_mask),
    .query_covered_o(query_covered)
  );

  // fills met by a queued or arriving probe are dropped
  assign query_vmid[QUERY_GTLB] = fill_i.vmid_idx;
  assign query_gppn[QUERY_GTLB] = fill_i.gppn;
  assign query_mask[QUERY_GTLB] = g_size_mask(fill_i.size[1:0]);
  assign query_vmid[QUERY_GWC] = gwc_fill_i.vmid_idx;
  assign query_gppn[QUERY_GWC] = gwc_fill_i.gppn;
  assign query_mask[QUERY_GWC] = level_mask(gwc_fill_i.level);

  assign gwc_fill_ready_o = alive_q;

  dkt_gwc u_gwc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .search_vmid_i(look.vmid_idx),
    .search_gppn_i(look.gppn),
    .search_o     (walk_cache),
    .fill_valid_i (gwc_fill_valid_i && gwc_fill_ready_o),
    .fill_i       (gwc_fill_i),
    .fill_drop_i  (query_covered[QUERY_GWC]),
    .ctx_state_i  (ctx_state_i),
    .kill_i       (kill_i),
    .gpa_probe_i  (gpa_probe_i)
  );

  // lookup slots, oldest first
  always_comb begin
    for (int slot = 0; slot < LOOKUP_SLOTS; slot++) begin
      slot_issuable[slot] = slot_valid_q[slot] && !hold[slot_req_q[slot].vmid_idx]
                         && (slot_fresh_q[slot] || slot_left_q[slot] != '0);
    end
  end

  dkt_age_matrix #(
    .WIDTH(LOOKUP_SLOTS)
  ) u_slot_age (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .alloc_i (slot_alloc),
    .req_i   (slot_issuable),
    .oldest_o(unused_slot_oldest),
    .found_o (slot_found),
    .index_o (slot_pick)
  );

  dkt_find_first #(
    .WIDTH(LOOKUP_SLOTS)
  ) u_free_slot (
    .req_i  (~slot_valid_q),
    .grant_o(unused_free_grant),
    .index_o(free_slot),
    .found_o(free_found)
  );

  assign req_ready_o = req_ready_q;
  assign req_take = req_valid_i && req_ready_o;
  assign slot_alloc = req_take ? LOOKUP_SLOTS'(1) << free_slot : '0;

  // A waiting slot goes ahead of a new request, which issues in its handshake cycle only
  // when no slot is ready to read.
  assign issue_from_slot = slot_found;
  assign issue_from_req = !slot_found && req_take && !hold[req_i.vmid_idx];
  assign issue_vmid = issue_from_slot ? slot_req_q[slot_pick].vmid_idx : req_i.vmid_idx;
  assign issue_gppn = issue_from_slot ? slot_req_q[slot_pick].gppn : req_i.gppn;
  assign issue_slot = issue_from_slot ? slot_pick : free_slot;
  assign issue_sizes = issue_from_slot && !slot_fresh_q[slot_pick] ? slot_left_q[slot_pick] :
      ctx_state_i.g_sizes[issue_vmid];

  dkt_find_first #(
    .WIDTH(NUM_G_SIZES)
  ) u_issue_size (
    .req_i  (issue_sizes),
    .grant_o(unused_issue_grant),
    .index_o(issue_size),
    .found_o(issue_reads)
  );

  assign issue_first = size_mask_t'(1) << issue_size;
  assign slot_wants_ram = issue_from_slot && issue_reads;
  assign req_wants_ram = issue_from_req && issue_reads;

  // a lookup with no size to read still passes the compare stage for the walk cache
  assign issue_fire = (issue_from_slot || issue_from_req) && (!issue_reads || op == OP_LOOKUP);

  // fill engine
  dkt_gtlb_fill u_fill (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alive_i          (alive_q),
    .fill_valid_i     (fill_valid_i),
    .fill_ready_o     (fill_ready_o),
    .fill_i           (fill_i),
    .fill_note_valid_o(fill_note_valid_o),
    .fill_note_o      (fill_note_o),
    .g_epoch_i        (ctx_state_i.g_epoch),
    .kill_i           (kill_i),
    .gpa_probe_i      (gpa_probe_i),
    .covered_i        (query_covered[QUERY_GTLB]),
    .op_i             (op),
    .victim_i         (fill_victim),
    .request_o        (fill_request),
    .write_o          (fill_write),
    .write_ok_o       (fill_write_ok),
    .entry_o          (fill_entry),
    .set_o            (fill_set),
    .way_o            (fill_way)
  );

  assign write_commit = op == OP_FILL_WRITE && fill_write_ok;

  // Only a waiting slot ages. A new request reads only in its handshake cycle, and it still
  // counts as pending so that a scrub that is not urgent leaves that cycle to it.
  assign lookup_aged = slot_wants_ram && lookup_age_q >= AGE_W'(AGE_LIMIT);
  assign lookup_wants_ram = slot_wants_ram || req_wants_ram;
  assign lookup_pending = slot_wants_ram || req_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_age_q <= '0;
    end else if (!slot_wants_ram || lookup_grant) begin
      lookup_age_q <= '0;
    end else if (lookup_age_q != '1) begin
      lookup_age_q <= lookup_age_q + 1'b1;
    end
  end

  // ram cycle owner
  dkt_bank_arb #(
    .AGE_LIMIT(AGE_LIMIT)
  ) u_arb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .alive_i         (alive_q),
    .probe_valid_i   (probe_read),
    .fill_valid_i    (fill_request),
    .scrub_valid_i   (scrub_valid_i),
    .scrub_urgent_i  (scrub_urgent_i),
    .lookup_valid_i  (lookup_wants_ram),
    .lookup_aged_i   (lookup_aged),
    .lookup_pending_i(lookup_pending),
    .fill_grant_o    (fill_grant),
    .probe_grant_o   (probe_grant),
    .scrub_grant_o   (scrub_grant),
    .lookup_grant_o  (lookup_grant),
    .scrub_ready_o   (scrub_ready_o)
  );

  always_comb begin
    op = OP_IDLE;
    if (fill_grant) begin
      op = fill_write ? OP_FILL_WRITE : OP_FILL_READ;
    end else if (scrub_grant) begin
      op = OP_SCRUB;
    end else if (lookup_grant) begin
      op = OP_LOOKUP;
    end else if (probe_grant) begin
      op = OP_PROBE;
    end
  end

  always_comb begin
    unique case (op)
      OP_PROBE: set = probe_set;
      OP_FILL_READ, OP_FILL_WRITE: set = fill_set;
      OP_LOOKUP: set = gtlb_set_of(issue_gppn, issue_size);
      OP_SCRUB: set = scrub_set_i;
      default: set = '0;
    endcase
  end

  // one ram per way, so a fill writes exactly one of them
  for (genvar way = 0; way < GTLB_WAYS; way++) begin : g_way
    assign ram_enable[way] = (op != OP_IDLE && op != OP_FILL_WRITE)
                          || (write_commit && fill_way == gtlb_way_t'(way));

    dkt_ram_sp #(
      .DATA_W($bits(gtlb_entry_t)),
      .DEPTH (GTLB_SETS)
    ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_enable[way]),
      .we_i   (op == OP_FILL_WRITE),
      .addr_i (set),
      .wdata_i(fill_entry),
      .rdata_o(ram_rdata[way])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_op_q <= OP_IDLE;
      look_valid_q <= 1'b0;
    end else begin
      compare_op_q <= op == OP_FILL_WRITE ? OP_IDLE : op;
      look_valid_q <= look_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    compare_set_q <= set;
    if (issue_fire) begin
      look_slot_q <= issue_slot;
      look_size_q <= issue_size;
      look_last_q <= (issue_sizes & ~issue_first) == '0;
      look_read_q <= issue_reads;
    end
  end

  // way compare, one cycle after the read
  assign look = slot_req_q[look_slot_q];
  assign set_valid = valid_q[compare_set_q];

  always_comb begin
    for (int way = 0; way < GTLB_WAYS; way++) begin
      logic [VMID_IDX_W-1:0] vmid_idx;
      logic [1:0] size;
      logic [GPPN_W-1:0] gppn;
      logic current;

      vmid_idx = ram_rdata[way].vmid_idx;
      size = ram_rdata[way].size;
      gppn = ram_rdata[way].gppn;
      current = ram_rdata[way].g_epoch == ctx_state_i.g_epoch[vmid_idx];
      live[way] = set_valid[way] && current;

      hit[way] = compare_op_q == OP_LOOKUP && live[way] && vmid_idx == look.vmid_idx
              && size == look_size_q && g_leaf_contains(gppn, size, look.gppn);

      same_key[way] = live[way] && vmid_idx == fill_entry.vmid_idx && size == fill_entry.size
                   && gppn == fill_entry.gppn;
      free[way] = !live[way];

      unique case (compare_op_q)
        OP_PROBE: begin
          clear_mask[way] = set_valid[way] && probe_vmids[vmid_idx] &&
              g_leaf_contains(gppn, size, probe_gppn);
        end
        OP_SCRUB: clear_mask[way] = set_valid[way] && !current;
        default:  clear_mask[way] = 1'b0;
      endcase
    end
  end

  dkt_find_first #(
    .WIDTH(GTLB_WAYS)
  ) u_hit_way (
    .req_i  (hit),
    .grant_o(unused_hit_grant),
    .index_o(hit_way),
    .found_o(hit_found)
  );

  // fill victim: the live way of the same key, then an invalid or dead way, then plru
  dkt_find_first #(
    .WIDTH(GTLB_WAYS)
  ) u_same_way (
    .req_i  (same_key),
    .grant_o(unused_same_grant),
    .index_o(same_way),
    .found_o(same_found)
  );

  dkt_find_first #(
    .WIDTH(GTLB_WAYS)
  ) u_free_way (
    .req_i  (free),
    .grant_o(unused_free_way_grant),
    .index_o(free_way),
    .found_o(free_way_found)
  );

  assign plru_way = plru_victim(plru_q[compare_set_q]);
  assign fill_victim = same_found ? same_way : free_way_found ? free_way : plru_way;

  // A compare of a vmid whose probe has arrived is thrown away, because the probe may not
  // have cleared that set yet. The slot reads the size again once the probe has finished.
  assign look_fenced = gpa_probe_i.valid && gpa_probe_i.vmid_mask[look.vmid_idx]
                    || hold[look.vmid_idx];
  assign look_killed = kill_i.valid && kill_i.g_stage && kill_i.vmid_mask[look.vmid_idx];
  assign look_hit = hit_found && !look_killed;
  assign look_respond = look_valid_q && !look_fenced && (look_hit || look_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_q <= '0;
    end else begin
      resp_valid_q <= look_respond;
      if (look_respond) begin
        resp_q.walker <= look.walker;
        resp_q.leaf_hit <= look_hit;
        resp_q.ppn <= look_hit ? g_leaf_page(ram_rdata[hit_way].ppn, look_size_q, look.gppn) : '0;
        resp_q.size <= look_hit ? page_size_e'({1'b0, look_size_q}) : SIZE_4K;
        resp_q.perm <= look_hit ? ram_rdata[hit_way].perm : '0;
        resp_q.pbmt <= look_hit ? ram_rdata[hit_way].pbmt : '0;
        resp_q.table_hit <= walk_cache.hit;
        resp_q.table_level <= walk_cache.level;
        resp_q.table_ppn <= walk_cache.table_ppn;
      end
    end
  end

  assign resp_valid_o = resp_valid_q;
  assign resp_o = resp_q;

  // slot bookkeeping, a compare result wins over an issue of the same slot
  always_comb begin
    slot_valid_d = slot_valid_q;
    slot_fresh_d = slot_fresh_q;
    slot_left_d  = slot_left_q;
    look_valid_d = issue_fire;

    if (req_take) begin
      slot_valid_d[free_slot] = 1'b1;
      slot_fresh_d[free_slot] = 1'b1;
      slot_left_d[free_slot]  = '0;
    end

    if (issue_fire) begin
      slot_fresh_d[issue_slot] = 1'b0;
      slot_left_d[issue_slot]  = issue_sizes & ~issue_first;
    end

    // a compare thrown away by a probe gives its size back to the slot
    if (look_valid_q && look_fenced) begin
      if (look_read_q) begin
        slot_left_d[look_slot_q][look_size_q] = 1'b1;
      end else begin
        slot_fresh_d[look_slot_q] = 1'b1;
      end
    end

    if (look_respond) begin
      slot_valid_d[look_slot_q] = 1'b0;
      if (issue_fire && issue_slot == look_slot_q) begin
        look_valid_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_fresh_q <= '0;
      slot_left_q  <= '0;
      req_ready_q  <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_fresh_q <= slot_fresh_d;
      slot_left_q  <= slot_left_d;
      req_ready_q  <= slot_valid_d != '1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      slot_req_q[free_slot] <= req_i;
    end
  end

  // A fill written at the edge of a clear of the same way wins over the clear, because the clear
  // was decided on the old contents.
  always_comb begin
    valid_d = valid_q;
    plru_d = plru_q;

    valid_d[compare_set_q] = valid_q[compare_set_q] & ~clear_mask;
    if (write_commit) begin
      valid_d[fill_set][fill_way] = 1'b1;
    end

    if (look_valid_q && look_hit) begin
      plru_d[compare_set_q] = plru_touch(plru_q[compare_set_q], hit_way);
    end
    if (write_commit) begin
      plru_d[fill_set] = plru_touch(plru_d[fill_set], fill_way);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      valid_q <= valid_d;
      plru_q  <= plru_d;
    end
  end

  // handshakes and ordering
  `DKT_ASSERT(LookupOnlyWithSlot, !look_valid_q || slot_valid_q[look_slot_q])
  `DKT_ASSERT(ReadyMeansFreeSlot, !req_ready_o || free_found)
  `DKT_ASSERT(LookupComparesItsRead, !(look_valid_q && look_read_q) || compare_op_q == OP_LOOKUP)
  `DKT_ASSERT(HeldNotAnswered, !look_respond || !hold[look.vmid_idx])

  // ram arbitration
  `DKT_ASSERT(ScrubTakenWhenGranted, (scrub_valid_i && scrub_ready_o) == (op == OP_SCRUB))
  `DKT_ASSERT(FillGrantedOnlyWhenAsked, !fill_grant || fill_request)
  `DKT_ASSERT_KNOWN(RamRequestsKnown, {probe_read, fill_request, slot_wants_ram, req_wants_ram})

  // one live entry per set and key
  `DKT_ASSERT_ONEHOT0(OneHitPerSet, hit)
  `DKT_ASSERT(OneEntryPerKey, compare_op_q != OP_FILL_READ || $onehot0(same_key))

  // known inputs and outputs
  `DKT_ASSERT_KNOWN(ValidInKnown, {req_valid_i, fill_valid_i, gwc_fill_valid_i, scrub_valid_i})
  `DKT_ASSERT_KNOWN(PulseInKnown, {kill_i.valid, gpa_probe_i.valid, scrub_urgent_i})
  `DKT_ASSERT(ReqKnown, !req_valid_i || !$isunknown(req_i))
  `DKT_ASSERT(ScrubSetKnown, !scrub_valid_i || !$isunknown(scrub_set_i))
  `DKT_ASSERT_KNOWN(ReadyKnown, {req_ready_o, fill_ready_o, gwc_fill_ready_o, scrub_ready_o,
                                 probe_ready_o})
  `DKT_ASSERT_KNOWN(PulseOutKnown, {resp_valid_o, fill_note_valid_o, probe_done_o})
  `DKT_ASSERT(RespKnown, !resp_valid_o || !$isunknown(resp_o))

endmodule

`include "dkt_assert.svh"

module dkt_l2_bank
  import dkt_pkg::*;
  import dkt_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // lookups from the slices
  input  logic       [NUM_CORES-1:0] lookup_valid_i,
  input  l2_lookup_t [NUM_CORES-1:0] lookup_i,
  output logic       [NUM_CORES-1:0] lookup_grant_o,
  output logic                       result_valid_o,
  output l2_result_t                 result_o,

  // fills
  input  logic        fill_valid_i,
  input  l2_fill_op_t fill_i,
  output logic        fill_idle_o,

  // probes
  input  logic                              probe_valid_i,
  input  l2_probe_ref_t                     probe_ref_i,
  output logic                              probe_pop_o,
  output logic                              probe_finish_o,
  output logic          [PROBE_INDEX_W-1:0] probe_finish_index_o,
  input  logic          [  PROBE_DEPTH-1:0] ring_valid_i,
  input  l2_probe_t     [  PROBE_DEPTH-1:0] ring_i,

  // contexts
  input vs_epochs_t  vs_epoch_i,
  input ctx_epochs_t ctx_epoch_i,
  input ctx_select_t kill_i,
  input ctx_select_t probe_ctx_i,

  // scrubber
  input  logic    scrub_valid_i,
  output logic    scrub_ready_o,
  input  l2_set_t scrub_set_i,
  input  logic    scrub_urgent_i
);

  if (AGE_LIMIT >= 2 ** AGE_W) begin : g_age_width_check
    $error("dkt_l2_bank needs an AGE_W that counts to AGE_LIMIT");
  end

  logic alive_q;

  // fill engine
  fill_state_e fill_state_d;
  fill_state_e fill_state_q;
  logic fill_doomed_q;
  l2_set_t fill_set_q;
  l2_entry_t fill_entry_q;
  l2_way_t fill_way_d;
  l2_way_t fill_way_q;
  logic [L2_WAYS-1:0] fill_clear_d;
  logic [L2_WAYS-1:0] fill_clear_q;
  logic fill_request;
  logic fill_fenced;
  logic write_commit;
  logic ram_read;
  logic [L2_WAYS-1:0] write_mask;

  // arbitration
  logic [NUM_CORES-1:0][AGE_W-1:0] lookup_age_q;
  logic [NUM_CORES-1:0] lookup_ripe;
  logic [NUM_CORES-1:0] lookup_request;
  logic [NUM_CORES-1:0] lookup_pick;
  logic [NUM_CORES-1:0] lookup_grant;
  l2_set_t [NUM_CORES-1:0] core_set;
  logic [CORE_W-1:0] lookup_core;
  logic lookup_found;
  logic lookup_any;
  logic lookup_aged_any;
  logic lookup_take;
  bank_op_e fill_op;
  bank_op_e op;
  logic fill_owns;
  logic write_owns;
  logic probe_owns;
  logic scrub_owns;
  l2_set_t other_set;
  l2_set_t other_gated;
  l2_set_t lookup_set;
  l2_set_t set;
  l2_lookup_t lookup_selected;

  // pipeline
  bank_op_e read_op_q;
  bank_op_e check_op_q;
  l2_read_t read_d;
  l2_read_t read_q;
  l2_stage_t check_d;
  l2_stage_t check_q;
  l2_entry_t [L2_WAYS-1:0] ram_rdata;
  l2_entry_t [L2_WAYS-1:0] data_q;
  logic [L2_WAYS-1:0] ram_enable;

  // state
  logic [L2_SETS-1:0][L2_WAYS-1:0] valid_q;
  l2_plru_t [L2_SETS-1:0] plru_q;

  // compare
  l2_probe_t probe_entry;
  l2_tag_t lookup_tag;
  logic [L2_WAYS-1:0] live;
  logic [L2_WAYS-1:0] hit;
  logic [L2_WAYS-1:0] probe_match;
  logic [L2_WAYS-1:0] dead;
  logic [L2_WAYS-1:0] same_key;
  logic [L2_WAYS-1:0] free;
  logic [L2_WAYS-1:0] clear_mask;
  logic [PROBE_DEPTH-1:0] shadow;
  logic lookup_hit;
  logic hit_touch;
  l2_way_t hit_way;
  l2_way_t same_way;
  l2_way_t free_way;
  logic same_any;
  logic [L2_WAYS-1:0] same_grant;
  logic [L2_WAYS-1:0] unused_free_grant;
  logic free_any;
  l2_plru_t touched_hit;
  l2_plru_t touched_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // class requests
  assign lookup_any = lookup_valid_i != '0;
  assign fill_request = (fill_state_q == FILL_READ || fill_state_q == FILL_WRITE) && !fill_doomed_q;
  assign fill_op = fill_state_q == FILL_WRITE ? BANK_FILL_WRITE : BANK_FILL_READ;

  // The front holds every bank request until it is granted, so an age past the limit implies a
  // request and the aged class is decoded from flops alone.
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_age
    assign lookup_ripe[core] = lookup_age_q[core] >= AGE_W'(AGE_LIMIT);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookup_age_q[core] <= '0;
      end else if (!lookup_valid_i[core] || lookup_grant_o[core]) begin
        lookup_age_q[core] <= '0;
      end else if (lookup_age_q[core] != '1) begin
        lookup_age_q[core] <= lookup_age_q[core] + 1'b1;
      end
    end

    // A nonzero age means the request was there and not granted in the last cycle. The check
    // is written without |=> because Verilator 5.052 reports false failures of that form on
    // these generated requests.
    `DKT_ASSUME(LookupHeld, lookup_age_q[core] != '0 |-> lookup_valid_i[core])
  end

  assign lookup_aged_any = lookup_ripe != '0;
  assign lookup_request  = lookup_valid_i & (lookup_aged_any ? lookup_ripe : '1);

  // bank cycle owner
  dkt_bank_arb #(
    .AGE_LIMIT(AGE_LIMIT)
  ) u_arb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .alive_i         (alive_q),
    .probe_valid_i   (probe_valid_i),
    .fill_valid_i    (fill_request),
    .scrub_valid_i   (scrub_valid_i),
    .scrub_urgent_i  (scrub_urgent_i),
    .lookup_valid_i  (lookup_any),
    .lookup_aged_i   (lookup_aged_any),
    .lookup_pending_i(lookup_any),
    .fill_grant_o    (fill_owns),
    .probe_grant_o   (probe_owns),
    .scrub_grant_o   (scrub_owns),
    .lookup_grant_o  (lookup_take),
    .scrub_ready_o   (scrub_ready_o)
  );

  always_comb begin
    op = BANK_IDLE;
    if (fill_owns) begin
      op = fill_op;
    end else if (scrub_owns) begin
      op = BANK_SCRUB;
    end else if (lookup_take) begin
      op = BANK_LOOKUP;
    end else if (probe_owns) begin
      op = BANK_PROBE;
    end
  end

  // slice crossbar
  dkt_rr_arb #(
    .WIDTH(NUM_CORES)
  ) u_lookup_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (lookup_request),
    .advance_i(lookup_take),
    .grant_o  (lookup_pick),
    .index_o  (lookup_core),
    .found_o  (lookup_found)
  );

  assign lookup_grant = lookup_take ? lookup_pick : '0;
  assign lookup_grant_o = lookup_grant;
  assign lookup_selected = lookup_i[lookup_core];
  assign probe_pop_o = op == BANK_PROBE;

  // set of the other requesters
  assign write_owns = fill_owns && fill_state_q == FILL_WRITE;

  always_comb begin
    if (fill_owns) begin
      other_set = fill_set_q;
    end else if (probe_owns) begin
      other_set = l2_place(ring_i[probe_ref_i.index].vpn, probe_ref_i.size).set;
    end else begin
      other_set = scrub_set_i;
    end
  end

  assign other_gated = lookup_take ? '0 : other_set;

  // set of the granted lookup, or zero
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_set
    assign core_set[core] = l2_place(lookup_i[core].vpn, lookup_i[core].size).set;
  end

  always_comb begin
    lookup_set = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      lookup_set |= lookup_grant[core] ? core_set[core] : '0;
    end
  end

  assign set = lookup_set | other_gated;

  // every owner but a fill write reads all ways
  assign ram_read = (lookup_any || probe_valid_i || fill_request ||
                     scrub_valid_i && scrub_ready_o) && !write_owns;

  // a kill or probe in the write cycle itself still wins over the fill
  assign fill_fenced = context_hit(
      kill_i, fill_entry_q.vmid_idx, fill_entry_q.ctx_idx
  ) || context_hit(
      probe_ctx_i, fill_entry_q.vmid_idx, fill_entry_q.ctx_idx
  );
  assign write_commit = write_owns && !fill_fenced;
  assign write_mask = write_commit ? fill_clear_q | (L2_WAYS'(1'b1) << fill_way_q) : '0;

  // One ram per way, so a fill writes exactly one of them. Each way ram has its own address and
  // enable gates, because one gate driving all sixteen macro tiles is too slow.
  for (genvar way = 0; way < L2_WAYS; way++) begin : g_way
    logic ram_write;
    l2_set_t ram_set;

    assign ram_write = write_commit && fill_way_q == l2_way_t'(way);

    dkt_l2_ram_port u_port (
      .read_i      (ram_read),
      .write_i     (ram_write),
      .lookup_set_i(lookup_set),
      .other_set_i (other_gated),
      .enable_o    (ram_enable[way]),
      .set_o       (ram_set)
    );

    dkt_ram_sp #(
      .DATA_W($bits(l2_entry_t)),
      .DEPTH (L2_SETS)
    ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_enable[way]),
      .we_i   (ram_write),
      .addr_i (ram_set),
      .wdata_i(fill_entry_q),
      .rdata_o(ram_rdata[way])
    );
  end

  always_comb begin
    read_d.set = set;
    read_d.core = lookup_core;
    read_d.lookup = lookup_selected;
    read_d.lookup.stale = lookup_selected.stale ||
        context_hit(kill_i, lookup_selected.vmid_idx, lookup_selected.ctx_idx);
    read_d.probe_index = probe_ref_i.index;
  end

  // The valid snapshot is read one cycle after the ram address, to keep the 128-set read off the
  // arbitration path. No write can land in the address cycle, and clears of that cycle are
  // already in valid_q, so only the clears and writes of this cycle are masked.
  always_comb begin
    check_d.set = read_q.set;
    check_d.snap = valid_q[read_q.set] & ~(check_q.set == read_q.set ? clear_mask : '0) &
        ~(fill_set_q == read_q.set ? write_mask : '0);
    check_d.core = read_q.core;
    check_d.lookup = read_q.lookup;
    check_d.probe_index = read_q.probe_index;
    check_d.lookup.stale = read_q.lookup.stale ||
        context_hit(kill_i, read_q.lookup.vmid_idx, read_q.lookup.ctx_idx);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_op_q  <= BANK_IDLE;
      check_op_q <= BANK_IDLE;
    end else begin
      read_op_q  <= op;
      check_op_q <= read_op_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_q  <= read_d;
    check_q <= check_d;
    if (read_op_q != BANK_IDLE && read_op_q != BANK_FILL_WRITE) begin
      data_q <= ram_rdata;
    end
  end

  // way compare
  assign probe_entry = ring_i[check_q.probe_index];
  assign lookup_tag  = l2_place(check_q.lookup.vpn, check_q.lookup.size).tag;

  for (genvar way = 0; way < L2_WAYS; way++) begin : g_compare
    l2_entry_t entry;
    logic global_map;
    logic [VPN_W-1:0] page;

    assign entry = data_q[way];
    assign global_map = entry.data.global_map;
    assign page = l2_page(entry.tag, check_q.set, entry.data.size);
    assign live[way] = epochs_current(
        vs_epoch_i, ctx_epoch_i, entry.vmid_idx, entry.ctx_idx, global_map, entry.epoch
    );

    assign hit[way] = check_q.snap[way] && entry.data.size == check_q.lookup.size &&
        entry.tag == lookup_tag && entry.vmid_idx == check_q.lookup.vmid_idx &&
        (global_map || entry.ctx_idx == check_q.lookup.ctx_idx) &&
        entry.epoch.vs_epoch == check_q.lookup.epoch.vs_epoch &&
        (global_map || entry.epoch.ctx_epoch == check_q.lookup.epoch.ctx_epoch);

    assign probe_match[way] = check_q.snap[way] && probe_clears(
        probe_entry, entry.vmid_idx, entry.ctx_idx, global_map, page, entry.data.vs_size
    );

    assign dead[way] = check_q.snap[way] && !live[way];
    assign free[way] = !check_q.snap[way] || !live[way];

    // two entries that one lookup could both hit count as one key
    assign same_key[way] = check_q.snap[way] && live[way] &&
        entry.data.size == fill_entry_q.data.size && entry.tag == fill_entry_q.tag &&
        entry.vmid_idx == fill_entry_q.vmid_idx &&
        (global_map || fill_entry_q.data.global_map || entry.ctx_idx == fill_entry_q.ctx_idx);
  end

  // probes still queued or in flight hide their page, so a lookup that read the set before
  // the probe cleared it cannot refill a slice after the fence
  for (genvar index = 0; index < PROBE_DEPTH; index++) begin : g_shadow
    assign shadow[index] = ring_valid_i[index] && same_page(
        ring_i[index].vpn, check_q.lookup.vpn, check_q.lookup.size
    );
  end

  assign hit_way = way_of(hit);
  assign lookup_hit = hit != '0 && !check_q.lookup.stale && shadow == '0;
  assign hit_touch = check_op_q == BANK_LOOKUP && lookup_hit;

  // result to the collector
  always_comb begin
    result_valid_o = check_op_q == BANK_LOOKUP;
    result_o.core = check_q.core;
    result_o.slot = check_q.lookup.slot;
    result_o.size = check_q.lookup.size;
    result_o.hit = lookup_hit;
    result_o.payload.data = '0;
    result_o.payload.epoch = check_q.lookup.epoch;
    for (int way = 0; way < L2_WAYS; way++) begin
      result_o.payload.data |= hit[way] ? data_q[way].data : '0;
    end
  end

  // probe and scrub clears
  always_comb begin
    unique case (check_op_q)
      BANK_PROBE: clear_mask = probe_match;
      BANK_SCRUB: clear_mask = dead;
      default: clear_mask = '0;
    endcase
  end

  assign probe_finish_o = check_op_q == BANK_PROBE;
  assign probe_finish_index_o = check_q.probe_index;

  // victim order is the live way of the same key, an invalid or dead way, then plru
  dkt_find_first #(
    .WIDTH(L2_WAYS)
  ) u_same_way (
    .req_i  (same_key),
    .grant_o(same_grant),
    .index_o(same_way),
    .found_o(same_any)
  );

  dkt_find_first #(
    .WIDTH(L2_WAYS)
  ) u_free_way (
    .req_i  (free),
    .grant_o(unused_free_grant),
    .index_o(free_way),
    .found_o(free_any)
  );

  assign fill_way_d = same_any ? same_way : free_any ? free_way : plru_victim(plru_q[check_q.set]);
  assign fill_clear_d = same_key & ~same_grant;

  // fill engine
  always_comb begin
    fill_state_d = fill_state_q;
    unique case (fill_state_q)
      FILL_IDLE: begin
        if (fill_valid_i) begin
          fill_state_d = FILL_READ;
        end
      end
      FILL_READ: begin
        if (fill_doomed_q) begin
          fill_state_d = FILL_IDLE;
        end else if (op == BANK_FILL_READ) begin
          fill_state_d = FILL_WAIT;
        end
      end
      FILL_WAIT: begin
        if (check_op_q == BANK_FILL_READ) begin
          fill_state_d = FILL_WRITE;
        end
      end
      default: begin
        if (fill_doomed_q || op == BANK_FILL_WRITE) begin
          fill_state_d = FILL_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q  <= FILL_IDLE;
      fill_doomed_q <= 1'b0;
    end else begin
      fill_state_q <= fill_state_d;
      if (fill_state_q == FILL_IDLE) begin
        fill_doomed_q <= fill_i.doomed;
      end else begin
        fill_doomed_q <= fill_doomed_q || fill_fenced;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_state_q == FILL_IDLE && fill_valid_i) begin
      fill_set_q <= l2_place(fill_i.fill.vpn, fill_i.fill.data.size).set;
      fill_entry_q.tag <= l2_place(fill_i.fill.vpn, fill_i.fill.data.size).tag;
      fill_entry_q.vmid_idx <= fill_i.fill.vmid_idx;
      fill_entry_q.ctx_idx <= fill_i.fill.ctx_idx;
      fill_entry_q.epoch <= fill_i.fill.epoch;
      fill_entry_q.data <= fill_i.fill.data;
    end
    if (fill_state_q == FILL_WAIT && check_op_q == BANK_FILL_READ) begin
      fill_way_q   <= fill_way_d;
      fill_clear_q <= fill_clear_d;
    end
  end

  assign fill_idle_o = alive_q && fill_state_q == FILL_IDLE;

  // valid flops, a write wins over a clear of the same way
  for (genvar index = 0; index < L2_SETS; index++) begin : g_set
    logic clear_here;
    logic write_here;

    assign clear_here = check_q.set == l2_set_t'(index) && clear_mask != '0;
    assign write_here = write_commit && fill_set_q == l2_set_t'(index);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[index] <= '0;
      end else if (clear_here || write_here) begin
        valid_q[index] <= (valid_q[index] & ~(clear_here ? clear_mask : '0) &
                           ~(write_here ? write_mask : '0)) |
            (write_here ? L2_WAYS'(1'b1) << fill_way_q : '0);
      end
    end
  end

  // replacement state
  assign touched_hit = plru_touch(plru_q[check_q.set], hit_way);
  assign touched_write = plru_touch(
      hit_touch && check_q.set == fill_set_q ? touched_hit : plru_q[fill_set_q], fill_way_q
  );

  for (genvar index = 0; index < L2_SETS; index++) begin : g_plru
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        plru_q[index] <= '0;
      end else if (write_commit && fill_set_q == l2_set_t'(index)) begin
        plru_q[index] <= touched_write;
      end else if (hit_touch && check_q.set == l2_set_t'(index)) begin
        plru_q[index] <= touched_hit;
      end
    end
  end

  `DKT_ASSERT(LookupSet, op == BANK_LOOKUP |-> set == l2_place(lookup_selected.vpn,
                                                               lookup_selected.size).set)
  `DKT_ASSERT(ProbeSet, op == BANK_PROBE |-> set == l2_place(ring_i[probe_ref_i.index].vpn,
                                                             probe_ref_i.size).set)
  `DKT_ASSERT(FillSet, op == fill_op |-> set == fill_set_q)
  `DKT_ASSERT(ScrubSet, op == BANK_SCRUB |-> set == scrub_set_i)
  `DKT_ASSERT(ReadOwners, ram_read == (op != BANK_IDLE && op != BANK_FILL_WRITE))
  `DKT_ASSERT(WriteOwns, write_owns == (op == BANK_FILL_WRITE))
  `DKT_ASSERT_ONEHOT0(OneGrant, lookup_grant_o)
  `DKT_ASSERT(ArbiterSeesLookups, lookup_found == lookup_any)
  `DKT_ASSERT(OneHitPerKey, check_op_q == BANK_LOOKUP |-> $onehot0(hit))
  `DKT_ASSERT(ProbeOwnsBank, op == BANK_PROBE |-> probe_valid_i)
  `DKT_ASSERT(FillLoadsIdle, fill_valid_i |-> fill_idle_o)
  `DKT_ASSERT(
      FillReadReturns,
      fill_state_q == FILL_WAIT |-> read_op_q == BANK_FILL_READ || check_op_q == BANK_FILL_READ)
  `DKT_ASSERT(WriteHasVictim, op == BANK_FILL_WRITE |-> fill_state_q == FILL_WRITE)
  `DKT_ASSERT_KNOWN(GrantKnown, lookup_grant_o)
  `DKT_ASSERT_KNOWN(ResultValidKnown, result_valid_o)
  `DKT_ASSERT(ResultKnown, result_valid_o |-> !$isunknown(result_o))
  `DKT_ASSERT_KNOWN(ControlKnown, {fill_idle_o, scrub_ready_o, probe_pop_o, probe_finish_o})

endmodule

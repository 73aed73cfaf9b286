`include "dkt_assert.svh"

module dkt_l1_slots
  import dkt_pkg::*;
  import dkt_l1_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // allocation from the second stage
  input  logic       alloc_valid_i,
  input  alloc_req_t alloc_i,
  output logic       alloc_ready_o,

  // l2 lookups
  output logic     l2_req_valid_o,
  input  logic     l2_req_ready_i,
  output l2_req_t  l2_req_o,
  input  logic     l2_resp_valid_i,
  input  l2_resp_t l2_resp_i,

  // walk results for this core
  input logic                        walk_valid_i,
  input logic         [L1_SLOTS-1:0] walk_slots_i,
  input walk_result_t                walk_result_i,

  // contexts
  // slots read the vs and context epochs and size bits, and the context masks only
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_state_t               ctx_state_i,
  input ctx_kill_t                kill_i,
  input va_probe_t                va_probe_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic       [NUM_CUR-1:0] cur_valid_i,
  input ctx_bind_t  [NUM_CUR-1:0] cur_bind_i,
  input logic                     rebind_i,

  // refill
  output logic                  fill_valid_o,
  output logic                  fill_virt_o,
  output logic      [VPN_W-1:0] fill_vpn_o,
  output tlb_data_t             fill_data_o,

  // responses
  output logic       [L1_SLOTS-1:0] resp_valid_o,
  input  logic       [L1_SLOTS-1:0] resp_grant_i,
  input  logic                      resp_taken_i,
  output core_resp_t                resp_o,

  output ctx_ref_t [L1_SLOTS-1:0] slot_ref_o,
  output vs_need_t [L1_SLOTS-1:0] slot_need_o
);

  typedef logic [L1_SLOTS-1:0] slot_vec_t;

  // fields picked by the l2 request, refill and response selects
  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    ctx_bind_t binding;
    logic force_walk;
    logic relookup;
  } send_view_t;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    ctx_bind_t binding;
    tlb_data_t data;
    tlb_epoch_t epoch;
  } fill_view_t;

  typedef struct packed {
    req_attr_t attr;
    dkt_pte_pkg::access_check_t check;
    tlb_data_t data;
    logic fault_implicit;
    logic [PA_W-1:0] fault_gpa;
    logic [PPN_W-1:0] gppn;
  } resp_view_t;

  slot_state_e [L1_SLOTS-1:0] state_d;
  slot_state_e [L1_SLOTS-1:0] state_q;
  req_attr_t [L1_SLOTS-1:0] attr_q;
  vs_need_t [L1_SLOTS-1:0] need_q;
  slot_vec_t force_q;
  slot_vec_t relookup_q;
  slot_vec_t no_fill_q;
  slot_vec_t redo_q;
  slot_vec_t from_walk_q;
  slot_vec_t fill_pending_d;
  slot_vec_t fill_pending_q;
  logic [L1_SLOTS-1:0][SLOT_W-1:0] link_q;
  walk_result_t [L1_SLOTS-1:0] result_q;
  dkt_pte_pkg::access_check_t [L1_SLOTS-1:0] check;
  dkt_pte_pkg::access_check_t [L1_SLOTS-1:0] check_q;
  logic l2_valid_q;
  logic fill_valid_q;
  l2_req_t l2_req_d;
  l2_req_t l2_req_q;
  fill_stage_t fill_d;
  fill_stage_t fill_q;

  slot_vec_t free;
  slot_vec_t open;
  slot_vec_t same_page;
  slot_vec_t alloc_grant;
  slot_vec_t alloc_here;
  slot_vec_t primary_grant;
  slot_vec_t own_l2;
  slot_vec_t own_walk;
  slot_vec_t own;
  slot_vec_t stale;
  slot_vec_t kept;
  slot_vec_t discard;
  slot_vec_t follow_gets;
  slot_vec_t result_from_walk;
  slot_vec_t result_write;
  slot_vec_t to_force;
  slot_vec_t walk_again;
  slot_vec_t killed;
  slot_vec_t probed;
  slot_vec_t mark;
  slot_vec_t send;
  slot_vec_t send_grant;
  slot_vec_t fill_want;
  slot_vec_t fill_grant;
  slot_vec_t fill_owed;
  slot_vec_t freed;
  logic [SLOT_W-1:0] alloc_index;
  logic [SLOT_W-1:0] primary_index;
  logic [SLOT_W-1:0] send_index;
  logic [SLOT_W-1:0] fill_index;
  logic alloc_take;
  logic secondary;
  logic new_gets;
  logic new_walk;
  logic new_killed;
  logic new_probed;
  logic mark_new;
  logic send_found;
  logic l2_free;
  logic load_slot;
  logic load_new;
  logic fill_found;
  logic fill_kill;
  logic fill_hold;
  logic fill_retry_q;
  logic fill_mark;
  logic epoch_ok;
  logic [NUM_CUR-1:0] cur_hit;
  logic [VPN_W-1:0] fill_span;
  logic fill_probed;
  walk_result_t l2_result;
  send_view_t [L1_SLOTS-1:0] send_views;
  send_view_t send_view;
  send_view_t load_view;
  fill_view_t [L1_SLOTS-1:0] fill_views;
  fill_view_t fill_view;
  resp_view_t [L1_SLOTS-1:0] resp_views;
  resp_view_t resp_view;

  // per-slot conditions
  for (genvar slot = 0; slot < L1_SLOTS; slot++) begin : g_slot
    assign free[slot] = state_q[slot] == SLOT_FREE;
    assign send[slot] = state_q[slot] == SLOT_SEND;
    assign open[slot] = (state_q[slot] == SLOT_SEND || state_q[slot] == SLOT_WAIT)
                     && !no_fill_q[slot];
    assign same_page[slot] = attr_q[slot].binding.ctx_idx == alloc_i.attr.binding.ctx_idx
                          && attr_q[slot].vpn == alloc_i.attr.vpn;

    assign own_walk[slot] = walk_valid_i && walk_slots_i[slot];
    assign follow_gets[slot] = state_q[slot] == SLOT_FOLLOW && kept[link_q[slot]];
    assign result_from_walk[slot] = (state_q[slot] == SLOT_WAIT && own_walk[slot])
                                 || (state_q[slot] == SLOT_FOLLOW && own_walk[link_q[slot]])
                                 || (alloc_here[slot] && new_walk);
    assign result_write[slot] = (state_q[slot] == SLOT_WAIT && kept[slot]) || follow_gets[slot]
                             || (alloc_here[slot] && new_gets);

    assign check[slot] = check_attr(attr_q[slot], result_q[slot]);

    // A walk ends at its vs leaf when every class it knew of fails there. A slot whose own
    // check passes, because it joined the walk too late to be counted, walks again. Its forced
    // miss joins no walk that has begun, so that walk counts its class and it never walks again.
    assign walk_again[slot] = result_q[slot].fault_point == FAULT_AT_VS_PERM
                           && check[slot].status != RESP_PAGE_FAULT;
    assign to_force[slot] = (!from_walk_q[slot] && check[slot].status == RESP_GUEST_PAGE_FAULT)
                         || walk_again[slot];

    assign killed[slot] = kill_reaches(kill_i, attr_q[slot].binding);
    assign probed[slot] = probe_reaches(va_probe_i, attr_q[slot]);
    assign mark[slot] = killed[slot] || probed[slot];

    // a result formed before a covering fence is dropped and looked up again, unless it is
    // already on the core port
    assign stale[slot] = redo_q[slot] || mark[slot];
    assign kept[slot] = own[slot] && !stale[slot];
    assign discard[slot] = (state_q[slot] == SLOT_WAIT && own[slot] && stale[slot])
                        || (state_q[slot] == SLOT_RESULT && mark[slot])
                        || (state_q[slot] == SLOT_READY && mark[slot] && !resp_grant_i[slot]);

    assign fill_want[slot] = !no_fill_q[slot]
                          && ((state_q[slot] == SLOT_RESULT
                          && result_q[slot].fault_point == FAULT_AT_NONE
                          && !result_q[slot].no_fill)
                          || ((state_q[slot] == SLOT_READY || state_q[slot] == SLOT_FILL)
                          && fill_pending_q[slot]));
    assign fill_owed[slot] = fill_want[slot] && !fill_grant[slot];

    assign send_views[slot].vpn = attr_q[slot].vpn;
    assign send_views[slot].binding = attr_q[slot].binding;
    assign send_views[slot].force_walk = force_q[slot];
    assign send_views[slot].relookup = relookup_q[slot];

    assign fill_views[slot].vpn = attr_q[slot].vpn;
    assign fill_views[slot].binding = attr_q[slot].binding;
    assign fill_views[slot].data = result_q[slot].data;
    assign fill_views[slot].epoch = result_q[slot].epoch;

    assign resp_views[slot].attr = attr_q[slot];
    assign resp_views[slot].check = check_q[slot];
    assign resp_views[slot].data = result_q[slot].data;
    assign resp_views[slot].fault_implicit = result_q[slot].fault_implicit;
    assign resp_views[slot].fault_gpa = result_q[slot].fault_gpa;
    assign resp_views[slot].gppn = result_q[slot].gppn;

    assign resp_valid_o[slot] = state_q[slot] == SLOT_READY;
    assign slot_ref_o[slot].valid = !free[slot];
    assign slot_ref_o[slot].vmid_idx = attr_q[slot].binding.vmid_idx;
    assign slot_ref_o[slot].ctx_idx = attr_q[slot].binding.ctx_idx;
    assign slot_need_o[slot] = need_q[slot];

    `DKT_ASSERT(WalkAgainFromWalk,
                state_q[slot] == SLOT_RESULT && walk_again[slot] |-> from_walk_q[slot])
    `DKT_ASSERT(WalkAgainOnce, state_q[slot] == SLOT_RESULT && walk_again[slot] |-> !force_q[slot])
    `DKT_ASSERT(VsPermAnswersPageFault,
                resp_valid_o[slot] && result_q[slot].fault_point == FAULT_AT_VS_PERM
                |-> check_q[slot].status == RESP_PAGE_FAULT)
    `DKT_ASSERT(NeedHoldsOwnClass,
                !free[slot] |-> (need_q[slot] & attr_need(attr_q[slot])) != '0)
  end

  // allocation
  dkt_find_first #(
    .WIDTH(L1_SLOTS)
  ) u_alloc (
    .req_i  (free),
    .grant_o(alloc_grant),
    .index_o(alloc_index),
    .found_o(alloc_ready_o)
  );

  assign alloc_take = alloc_valid_i && alloc_ready_o;
  assign alloc_here = alloc_take ? alloc_grant : '0;

  // a miss to the page of an open primary follows it
  dkt_find_first #(
    .WIDTH(L1_SLOTS)
  ) u_primary (
    .req_i  (open & same_page & {L1_SLOTS{!alloc_i.force_walk}}),
    .grant_o(primary_grant),
    .index_o(primary_index),
    .found_o(secondary)
  );

  // incoming results, followers copy the result of their primary in the same cycle
  assign own_l2 = l2_resp_valid_i ? slot_vec_t'(1) << l2_resp_i.slot : '0;
  assign own = own_l2 | own_walk;

  dkt_any_match #(
    .WIDTH(L1_SLOTS)
  ) u_new_gets (
    .in_i (primary_grant & kept),
    .any_o(new_gets)
  );

  dkt_any_match #(
    .WIDTH(L1_SLOTS)
  ) u_new_walk (
    .in_i (primary_grant & own_walk),
    .any_o(new_walk)
  );

  always_comb begin
    l2_result = '0;
    l2_result.data = l2_resp_i.data;
    l2_result.fault_point = FAULT_AT_NONE;
    l2_result.epoch = l2_resp_i.epoch;
  end

  // l2 request register, waiting slots go before a new miss
  dkt_rr_arb #(
    .WIDTH(L1_SLOTS)
  ) u_send_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (send),
    .advance_i(load_slot),
    .grant_o  (send_grant),
    .index_o  (send_index),
    .found_o  (send_found)
  );

  dkt_l1_onehot_mux #(
    .data_t(send_view_t),
    .COUNT (L1_SLOTS)
  ) u_send_mux (
    .select_i(send_grant),
    .data_i  (send_views),
    .data_o  (send_view)
  );

  assign l2_free   = !l2_valid_q || l2_req_ready_i;
  assign load_slot = l2_free && send_found;
  assign load_new  = l2_free && !send_found && alloc_take && !secondary;

  always_comb begin
    if (load_slot) begin
      load_view = send_view;
    end else begin
      load_view.vpn = alloc_i.attr.vpn;
      load_view.binding = alloc_i.attr.binding;
      load_view.force_walk = alloc_i.force_walk;
      load_view.relookup = 1'b0;
    end

    l2_req_d.slot = load_slot ? send_index : alloc_index;
    l2_req_d.vpn = load_view.vpn;
    l2_req_d.vmid_idx = load_view.binding.vmid_idx;
    l2_req_d.ctx_idx = load_view.binding.ctx_idx;
    l2_req_d.sizes = ctx_state_i.ctx_sizes[load_view.binding.ctx_idx]
                   | ctx_state_i.vmid_sizes[load_view.binding.vmid_idx];
    l2_req_d.force_walk = load_view.force_walk;
    l2_req_d.relookup = load_view.relookup;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_valid_q <= 1'b0;
    end else if (l2_free) begin
      l2_valid_q <= load_slot || load_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_slot || load_new) begin
      l2_req_q <= l2_req_d;
    end
  end

  assign l2_req_valid_o = l2_valid_q;
  assign l2_req_o = l2_req_q;

  // no-fill mark of a miss allocated on the edge of a kill or probe
  assign new_killed = kill_reaches(kill_i, alloc_i.attr.binding);
  assign new_probed = probe_reaches(va_probe_i, alloc_i.attr);
  assign mark_new = new_killed || new_probed;

  // refill select, one per cycle, a slot that has answered is held until its refill is taken
  dkt_rr_arb #(
    .WIDTH(L1_SLOTS)
  ) u_fill_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (fill_hold ? '0 : fill_want),
    .advance_i(fill_found),
    .grant_o  (fill_grant),
    .index_o  (fill_index),
    .found_o  (fill_found)
  );

  dkt_l1_onehot_mux #(
    .data_t(fill_view_t),
    .COUNT (L1_SLOTS)
  ) u_fill_mux (
    .select_i(fill_grant),
    .data_i  (fill_views),
    .data_o  (fill_view)
  );

  always_comb begin
    fill_d.killed = mark[fill_index];
    fill_d.vpn = fill_view.vpn;
    fill_d.binding = fill_view.binding;
    fill_d.data = fill_view.data;
    fill_d.epoch = fill_view.epoch;
  end

  // a probe takes the compare port of the array, so the refill waits one cycle, and it is
  // dropped when a second probe follows
  assign fill_hold = fill_valid_q && va_probe_i.valid && !fill_retry_q;
  assign fill_span = size_mask(fill_q.data.vs_size);
  assign fill_probed = va_probe_i.valid
                    && (va_probe_i.vmid_mask[fill_q.binding.vmid_idx]
                     || va_probe_i.ctx_mask[fill_q.binding.ctx_idx])
                    && ((fill_q.vpn ^ va_probe_i.vpn) & fill_span) == '0;
  assign fill_mark = fill_kill || fill_probed;

  // refill checks against the live contexts and epochs
  assign fill_kill = kill_reaches(kill_i, fill_q.binding);

  for (genvar cur = 0; cur < NUM_CUR; cur++) begin : g_cur
    assign cur_hit[cur] = cur_valid_i[cur]
                       && (fill_q.data.global_map
                         ? cur_bind_i[cur].vmid_idx == fill_q.binding.vmid_idx
                         : cur_bind_i[cur].ctx_idx == fill_q.binding.ctx_idx);
  end

  assign epoch_ok = fill_q.epoch.vs_epoch == ctx_state_i.vs_epoch[fill_q.binding.vmid_idx]
                 && (fill_q.data.global_map
                  || fill_q.epoch.ctx_epoch == ctx_state_i.ctx_epoch[fill_q.binding.ctx_idx]);

  assign fill_valid_o = fill_valid_q && !va_probe_i.valid && !fill_q.killed && !fill_kill
                     && !rebind_i && cur_hit != '0 && epoch_ok;
  assign fill_virt_o = cur_hit[1];
  assign fill_vpn_o = fill_q.vpn;
  assign fill_data_o = fill_q.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_retry_q <= 1'b0;
    end else begin
      fill_valid_q <= fill_found || fill_hold;
      fill_retry_q <= fill_hold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_found) begin
      fill_q <= fill_d;
    end else if (fill_hold) begin
      fill_q.killed <= fill_q.killed || fill_mark;
    end
  end

  // slot sequencing
  assign freed = resp_taken_i ? resp_grant_i : '0;

  always_comb begin
    for (int unsigned slot = 0; slot < L1_SLOTS; slot++) begin
      state_d[slot] = state_q[slot];
      unique case (state_q[slot])
        SLOT_FREE: begin
          if (alloc_here[slot]) begin
            if (secondary) begin
              state_d[slot] = new_gets ? SLOT_RESULT : SLOT_FOLLOW;
            end else begin
              state_d[slot] = load_new ? SLOT_WAIT : SLOT_SEND;
            end
          end
        end
        SLOT_SEND: begin
          if (load_slot && send_grant[slot]) begin
            state_d[slot] = SLOT_WAIT;
          end
        end
        SLOT_WAIT: begin
          if (own[slot]) begin
            state_d[slot] = stale[slot] ? SLOT_SEND : SLOT_RESULT;
          end
        end
        SLOT_FOLLOW: begin
          if (follow_gets[slot]) begin
            state_d[slot] = SLOT_RESULT;
          end
        end
        SLOT_RESULT: begin
          state_d[slot] = to_force[slot] || discard[slot] ? SLOT_SEND : SLOT_READY;
        end
        SLOT_READY: begin
          if (freed[slot]) begin
            state_d[slot] = fill_owed[slot] ? SLOT_FILL : SLOT_FREE;
          end else if (discard[slot]) begin
            state_d[slot] = SLOT_SEND;
          end
        end
        SLOT_FILL: begin
          if (!fill_owed[slot]) begin
            state_d[slot] = SLOT_FREE;
          end
        end
      endcase
    end
  end

  for (genvar slot = 0; slot < L1_SLOTS; slot++) begin : g_slot_reg
    assign fill_pending_d[slot] = fill_owed[slot]
                               && (state_d[slot] == SLOT_READY || state_d[slot] == SLOT_FILL);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[slot]        <= SLOT_FREE;
        force_q[slot]        <= 1'b0;
        relookup_q[slot]     <= 1'b0;
        no_fill_q[slot]      <= 1'b0;
        redo_q[slot]         <= 1'b0;
        from_walk_q[slot]    <= 1'b0;
        fill_pending_q[slot] <= 1'b0;
        link_q[slot]         <= '0;
        attr_q[slot]         <= '0;
        need_q[slot]         <= '0;
      end else begin
        state_q[slot]        <= state_d[slot];
        fill_pending_q[slot] <= fill_pending_d[slot];

        // a follower adds its class to the primary's miss
        if (alloc_here[slot]) begin
          need_q[slot] <= attr_need(alloc_i.attr);
        end else if (alloc_take && secondary && primary_grant[slot]) begin
          need_q[slot] <= need_q[slot] | attr_need(alloc_i.attr);
        end

        // a lookup issued from now on comes after the fence, so a discard clears no-fill
        if (alloc_here[slot]) begin
          attr_q[slot]    <= alloc_i.attr;
          force_q[slot]   <= alloc_i.force_walk;
          no_fill_q[slot] <= mark_new;
          redo_q[slot]    <= 1'b0;
          link_q[slot]    <= primary_index;
        end else begin
          no_fill_q[slot] <= state_d[slot] != SLOT_FREE && !discard[slot]
                          && (no_fill_q[slot] || mark[slot]);
          redo_q[slot] <= state_q[slot] == SLOT_WAIT && !own[slot] && stale[slot];
          if (state_q[slot] == SLOT_RESULT && to_force[slot]) begin
            force_q[slot] <= 1'b1;
          end
        end

        if (result_write[slot]) begin
          from_walk_q[slot] <= result_from_walk[slot];
        end

        // A slot sent back by a fence looks up again as a relookup. A forced walk alone, for a
        // g-stage replay or a walk again, is not one.
        if (state_d[slot] == SLOT_SEND && state_q[slot] != SLOT_SEND) begin
          relookup_q[slot] <= discard[slot];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (result_write[slot]) begin
        result_q[slot] <= result_from_walk[slot] ? walk_result_i : l2_result;
      end
      if (state_q[slot] == SLOT_RESULT) begin
        check_q[slot] <= check[slot];
      end
    end
  end

  // response of the granted slot
  dkt_l1_onehot_mux #(
    .data_t(resp_view_t),
    .COUNT (L1_SLOTS)
  ) u_resp_mux (
    .select_i(resp_grant_i),
    .data_i  (resp_views),
    .data_o  (resp_view)
  );

  assign resp_o = translation_response(
      resp_view.attr,
      resp_view.check,
      resp_view.data,
      resp_view.fault_implicit,
      resp_view.fault_gpa,
      resp_view.gppn
  );

  `DKT_ASSERT(AllocOnlyWhenFree, alloc_valid_i && alloc_ready_o |-> alloc_grant != '0)
  `DKT_ASSERT(L2RespToWaiting,
              l2_resp_valid_i |-> state_q[l2_resp_i.slot] == SLOT_WAIT && !force_q[l2_resp_i.slot])
  `DKT_ASSERT(L2ReqHeld, l2_req_valid_o && !l2_req_ready_i |=> l2_req_valid_o && $stable(l2_req_o))
  `DKT_ASSERT(L2ReqSlotWaiting, l2_valid_q |-> state_q[l2_req_q.slot] == SLOT_WAIT)
  `DKT_ASSERT(GrantOnReady, (resp_grant_i & ~resp_valid_o) == '0)
  `DKT_ASSERT_ONEHOT0(GrantOneHot, resp_grant_i)
  `DKT_ASSERT_KNOWN(L2ReqValidKnown, l2_req_valid_o)
  `DKT_ASSERT(L2ReqKnown, l2_req_valid_o |-> !$isunknown(l2_req_o))
  `DKT_ASSERT_KNOWN(RespValidKnown, resp_valid_o)
  `DKT_ASSERT(RespKnown, resp_grant_i != '0 |-> !$isunknown(resp_o))
  `DKT_ASSERT_KNOWN(SlotRefKnown, slot_ref_o)
  `DKT_ASSERT_KNOWN(SlotNeedKnown, slot_need_o)
  `DKT_ASSERT_KNOWN(FillValidKnown, fill_valid_o)
  `DKT_ASSERT(FillNotWithProbe, fill_valid_o |-> !va_probe_i.valid)
  `DKT_ASSERT(FillHoldAlone, fill_hold |-> !fill_found)
  `DKT_ASSERT_KNOWN(AllocReadyKnown, alloc_ready_o)

  // results a covering fence made stale, tracked apart from the slot states
`ifndef SYNTHESIS
  slot_vec_t fenced_q;
  slot_vec_t reissue;

  assign reissue = load_slot ? send_grant : '0;

  for (genvar slot = 0; slot < L1_SLOTS; slot++) begin : g_fenced
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fenced_q[slot] <= 1'b0;
      end else if (alloc_here[slot] || reissue[slot] || state_d[slot] == SLOT_FREE) begin
        fenced_q[slot] <= 1'b0;
      end else if (mark[slot] && (state_q[slot] == SLOT_WAIT || state_q[slot] == SLOT_RESULT
                               || (state_q[slot] == SLOT_READY && !resp_grant_i[slot]))) begin
        fenced_q[slot] <= 1'b1;
      end
    end

    `DKT_ASSERT(StaleNeverPresented, resp_grant_i[slot] |-> !fenced_q[slot])
    `DKT_ASSERT(RelookupWhenFenced, reissue[slot] |-> relookup_q[slot] == fenced_q[slot])
    `DKT_ASSERT(StaleLookupDropped,
                state_q[slot] == SLOT_WAIT && result_write[slot] |-> !fenced_q[slot] && !mark[slot])
    `DKT_ASSERT(FollowerSkipsStale, follow_gets[slot] |-> !fenced_q[link_q[slot]])
    `DKT_ASSERT(SecondarySkipsStale,
                alloc_here[slot] && new_gets |-> (primary_grant & fenced_q) == '0)
  end
`endif

  for (genvar slot = 0; slot < L1_SLOTS; slot++) begin : g_slot_check
    `DKT_ASSERT(FollowerHasPrimary,
                state_q[slot] == SLOT_FOLLOW
                                    |-> state_q[link_q[slot]] == SLOT_SEND
                                    || state_q[link_q[slot]] == SLOT_WAIT)
    `DKT_ASSERT(WalkOnlyToWaiting, own_walk[slot] |-> state_q[slot] == SLOT_WAIT)
    `DKT_ASSERT(OneResultPerSlot, !(own_l2[slot] && own_walk[slot]))
    `DKT_ASSERT(
        FreeSlotClean,
        state_q[slot] == SLOT_FREE |-> !no_fill_q[slot] && !fill_pending_q[slot] && !redo_q[slot])
    `DKT_ASSERT(RedoOnlyWaiting, redo_q[slot] |-> state_q[slot] == SLOT_WAIT && no_fill_q[slot])
  end

endmodule

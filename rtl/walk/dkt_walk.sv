`include "dkt_assert.svh"

module dkt_walk
  import dkt_pkg::*;
  import dkt_pte_pkg::*;
  import dkt_walk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // walk starts and results
  input  logic                          start_valid_i,
  output logic                          start_ready_o,
  input  walk_start_t                   start_i,
  output logic        [NUM_WALKERS-1:0] walker_free_o,
  output logic        [NUM_WALKERS-1:0] walker_attach_ok_o,
  input  vs_need_t    [NUM_WALKERS-1:0] walker_need_i,
  output logic                          done_valid_o,
  input  logic                          done_ready_i,
  output walk_done_t                    done_o,
  output ctx_ref_t    [NUM_WALKERS-1:0] walker_ref_o,

  // contexts and fences
  output logic       [CTX_IDX_W-1:0] ctx_read_idx_o,
  input  ctx_key_t                   ctx_read_key_i,
  input  ctx_state_t                 ctx_state_i,
  // a kill of either stage and a probe with or without global entries poison the same walkers
  /* verilator lint_off UNUSEDSIGNAL */
  input  ctx_kill_t                  kill_i,
  input  va_probe_t                  va_probe_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                       restart_hold_o,

  // axi read master
  output logic    ar_valid_o,
  input  logic    ar_ready_i,
  output axi_ar_t ar_o,
  input  logic    r_valid_i,
  output logic    r_ready_o,
  input  axi_r_t  r_i,

  // vs walk cache
  output logic       vswc_req_valid_o,
  input  logic       vswc_req_ready_i,
  output vswc_req_t  vswc_req_o,
  input  logic       vswc_resp_valid_i,
  input  vswc_resp_t vswc_resp_i,
  output logic       vswc_fill_valid_o,
  input  logic       vswc_fill_ready_i,
  output vswc_fill_t vswc_fill_o,

  // g-stage tlb and g walk cache
  output logic       gtlb_req_valid_o,
  input  logic       gtlb_req_ready_i,
  output gtlb_req_t  gtlb_req_o,
  input  logic       gtlb_resp_valid_i,
  input  gtlb_resp_t gtlb_resp_i,
  output logic       gtlb_fill_valid_o,
  input  logic       gtlb_fill_ready_i,
  output gtlb_fill_t gtlb_fill_o,
  output logic       gwc_fill_valid_o,
  input  logic       gwc_fill_ready_i,
  output gwc_fill_t  gwc_fill_o,

  // commits
  output logic        l2_fill_valid_o,
  input  logic        l2_fill_ready_i,
  output l2_fill_t    l2_fill_o,
  output logic        split_valid_o,
  output split_note_t split_o
);

  localparam int unsigned RESTART_W = $clog2(RESTART_LIMIT + 1);

  walker_key_t [NUM_WALKERS-1:0] key_q;
  walker_state_t [NUM_WALKERS-1:0] state_q;
  walker_resp_t [NUM_WALKERS-1:0] resp_q;

  logic [NUM_WALKERS-1:0] busy_q;
  logic [NUM_WALKERS-1:0] busy_d;
  logic [NUM_WALKERS-1:0] poisoned_q;
  logic [NUM_WALKERS-1:0] poisoned_d;
  logic [NUM_WALKERS-1:0] event_q;
  logic [NUM_WALKERS-1:0] event_d;
  logic [NUM_WALKERS-1:0] want_vswc_q;
  logic [NUM_WALKERS-1:0] want_vswc_d;
  logic [NUM_WALKERS-1:0] want_gtlb_q;
  logic [NUM_WALKERS-1:0] want_gtlb_d;
  logic [NUM_WALKERS-1:0] want_read_q;
  logic [NUM_WALKERS-1:0] want_read_d;
  logic [NUM_WALKERS-1:0] wait_vswc_q;
  logic [NUM_WALKERS-1:0] wait_vswc_d;
  logic [NUM_WALKERS-1:0] wait_gtlb_q;
  logic [NUM_WALKERS-1:0] wait_gtlb_d;
  logic [NUM_WALKERS-1:0] wait_read_q;
  logic [NUM_WALKERS-1:0] wait_read_d;
  logic [NUM_WALKERS-1:0] result_q;
  logic [NUM_WALKERS-1:0] result_d;
  logic [NUM_WALKERS-1:0] commit_q;
  logic [NUM_WALKERS-1:0] commit_d;
  logic [NUM_WALKERS-1:0] finished_q;
  logic [NUM_WALKERS-1:0] finished_d;
  logic [NUM_WALKERS-1:0][RESTART_W-1:0] restarts_q;
  logic [NUM_WALKERS-1:0][RESTART_W-1:0] restarts_d;
  logic [NUM_WALKERS-1:0] at_limit;
  logic hold_d;
  logic hold_q;
  logic ready_q;

  logic start_fire;
  logic r_fire;
  walker_key_t start_key;

  logic [NUM_WALKERS-1:0] event_grant;
  logic [WALKER_W-1:0] event_pick;
  logic event_found;

  logic wb_valid;
  logic [WALKER_W-1:0] wb_walker;
  next_e wb_next;
  logic wb_begin;
  walker_state_t wb_state;
  logic log_valid;
  logic [WALKER_W-1:0] log_walker;
  logic [LOG_INDEX_W-1:0] log_index;
  fill_record_t log_record;
  logic [NUM_WALKERS-1:0] in_pipe;

  vswc_req_t [NUM_WALKERS-1:0] vswc_req;
  gtlb_req_t [NUM_WALKERS-1:0] gtlb_req;
  axi_ar_t [NUM_WALKERS-1:0] ar_req;
  logic [NUM_WALKERS-1:0] vswc_taken;
  logic [NUM_WALKERS-1:0] gtlb_taken;
  logic [NUM_WALKERS-1:0] read_taken;

  logic [NUM_WALKERS-1:0] commit_taken;
  logic [NUM_WALKERS-1:0] committing;

  logic [NUM_WALKERS-1:0] done_taken;
  logic [NUM_WALKERS-1:0] done_holds;

  logic [NUM_WALKERS-1:0] kill_hit;
  logic [NUM_WALKERS-1:0] probe_hit;
  logic [NUM_WALKERS-1:0] free_now;
  logic [NUM_WALKERS-1:0] restart;

  // start and context key
  assign start_ready_o = ready_q;
  assign start_fire = start_valid_i && start_ready_o;
  assign ctx_read_idx_o = start_i.ctx_idx;
  assign r_ready_o = ready_q;
  assign r_fire = r_valid_i && r_ready_o;

  always_comb begin
    start_key.vs_mode = stage_mode(ctx_read_key_i.vs_atp.mode);
    start_key.g_mode = ctx_read_key_i.virt ? stage_mode(ctx_read_key_i.g_atp.mode) : STAGE_BARE;
    start_key.vs_root = ctx_read_key_i.vs_atp.ppn;
    start_key.g_root = ctx_read_key_i.g_atp.ppn;
    start_key.vpn = start_i.vpn;
    start_key.vmid_idx = start_i.vmid_idx;
    start_key.ctx_idx = start_i.ctx_idx;
  end

  // event pick, one per cycle into the step pipeline
  dkt_rr_arb #(
    .WIDTH(NUM_WALKERS)
  ) u_event_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (event_q),
    .advance_i(event_found),
    .grant_o  (event_grant),
    .index_o  (event_pick),
    .found_o  (event_found)
  );

  dkt_walk_step u_step (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .event_valid_i (event_found),
    .event_walker_i(event_pick),
    .event_key_i   (key_q[event_pick]),
    .event_state_i (state_q[event_pick]),
    .event_resp_i  (resp_q[event_pick]),
    .event_need_i  (walker_need_i[event_pick]),
    .ctx_state_i   (ctx_state_i),
    .wb_valid_o    (wb_valid),
    .wb_walker_o   (wb_walker),
    .wb_next_o     (wb_next),
    .wb_begin_o    (wb_begin),
    .wb_state_o    (wb_state),
    .log_valid_o   (log_valid),
    .log_walker_o  (log_walker),
    .log_index_o   (log_index),
    .log_record_o  (log_record),
    .busy_o        (in_pipe)
  );

  // fence match, the probe region shrinks as the vs walk goes down
  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      kill_hit[w] = kill_i.valid && (kill_i.vmid_mask[key_q[w].vmid_idx]
                                  || kill_i.ctx_mask[key_q[w].ctx_idx]);
      probe_hit[w] = va_probe_i.valid && (va_probe_i.vmid_mask[key_q[w].vmid_idx]
                                       || va_probe_i.ctx_mask[key_q[w].ctx_idx])
                  && ((key_q[w].vpn ^ va_probe_i.vpn)
                      & size_mask(probe_size(key_q[w], state_q[w]))) == '0;
    end
  end

  // walker control
  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      logic started;
      logic written;
      logic vswc_answer;
      logic gtlb_answer;
      logic beat;
      logic cancel;

      started = start_fire && start_i.walker == WALKER_W'(w);
      written = wb_valid && wb_walker == WALKER_W'(w);
      vswc_answer = vswc_resp_valid_i && vswc_resp_i.walker == WALKER_W'(w);
      gtlb_answer = gtlb_resp_valid_i && gtlb_resp_i.walker == WALKER_W'(w);
      beat = r_fire && r_i.id == WALKER_W'(w);

      // a poisoned walker starts over instead of reading: it drops the read it has not
      // issued yet, discards the beat of the one it has, or stops at its next read
      cancel = poisoned_q[w] && want_read_q[w];
      restart[w] = cancel || (beat && poisoned_q[w])
                || (written && wb_next == NEXT_READ && poisoned_q[w]);

      free_now[w] = finished_q[w] && !result_q[w] && !done_holds[w] && !commit_q[w]
                 && !committing[w];

      busy_d[w] = (busy_q[w] && !free_now[w]) || started;
      finished_d[w] = (finished_q[w] && !free_now[w]) || (written && wb_next == NEXT_DONE);
      event_d[w] = (event_q[w] && !event_grant[w]) || started || vswc_answer || gtlb_answer
                || beat || restart[w];
      want_vswc_d[w] = (want_vswc_q[w] && !vswc_taken[w]) || (written && wb_next == NEXT_VSWC);
      want_gtlb_d[w] = (want_gtlb_q[w] && !gtlb_taken[w]) || (written && wb_next == NEXT_GTLB);
      want_read_d[w] = (want_read_q[w] && !read_taken[w] && !cancel)
                    || (written && wb_next == NEXT_READ && !poisoned_q[w]);
      wait_vswc_d[w] = (wait_vswc_q[w] && !vswc_answer) || vswc_taken[w];
      wait_gtlb_d[w] = (wait_gtlb_q[w] && !gtlb_answer) || gtlb_taken[w];
      wait_read_d[w] = (wait_read_q[w] && !beat) || read_taken[w];
      result_d[w] = (result_q[w] && !done_taken[w]) || (written && wb_next == NEXT_DONE);
      commit_d[w] = (commit_q[w] && !commit_taken[w])
                 || (written && wb_next == NEXT_DONE && wb_state.fault_point == FAULT_AT_NONE
                     && !poisoned_q[w]);

      // restarts of the walk, kept until the walker is freed
      if (free_now[w]) begin
        restarts_d[w] = '0;
      end else if (restart[w] && restarts_q[w] != RESTART_W'(RESTART_LIMIT)) begin
        restarts_d[w] = restarts_q[w] + 1'b1;
      end else begin
        restarts_d[w] = restarts_q[w];
      end
      at_limit[w] = restarts_d[w] == RESTART_W'(RESTART_LIMIT);

      // the first step of a walk records the epochs, so an earlier fence has nothing to undo
      poisoned_d[w] = busy_q[w] && !free_now[w]
                   && ((poisoned_q[w] && !(written && wb_begin)) || kill_hit[w] || probe_hit[w]);
    end
  end

  // restart hold, registered at the edge of the restart that reaches the limit
  dkt_any_match #(
    .WIDTH(NUM_WALKERS)
  ) u_hold_any (
    .in_i (at_limit),
    .any_o(hold_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      restarts_q <= '0;
      hold_q <= 1'b0;
      busy_q <= '0;
      poisoned_q <= '0;
      event_q <= '0;
      want_vswc_q <= '0;
      want_gtlb_q <= '0;
      want_read_q <= '0;
      wait_vswc_q <= '0;
      wait_gtlb_q <= '0;
      wait_read_q <= '0;
      result_q <= '0;
      commit_q <= '0;
      finished_q <= '0;
    end else begin
      ready_q <= 1'b1;
      restarts_q <= restarts_d;
      hold_q <= hold_d;
      busy_q <= busy_d;
      poisoned_q <= poisoned_d;
      event_q <= event_d;
      want_vswc_q <= want_vswc_d;
      want_gtlb_q <= want_gtlb_d;
      want_read_q <= want_read_d;
      wait_vswc_q <= wait_vswc_d;
      wait_gtlb_q <= wait_gtlb_d;
      wait_read_q <= wait_read_d;
      result_q <= result_d;
      commit_q <= commit_d;
      finished_q <= finished_d;
    end
  end

  // walker tables
  for (genvar w = 0; w < NUM_WALKERS; w++) begin : g_walker
    logic started;
    logic written;
    logic beat;

    assign started = start_fire && start_i.walker == WALKER_W'(w);
    assign written = wb_valid && wb_walker == WALKER_W'(w);
    assign beat = r_fire && r_i.id == WALKER_W'(w);

    // a new or restarted walk is matched by fences at its root level, never at the levels or
    // leaf size of the walk or attempt before it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        key_q[w]   <= '0;
        state_q[w] <= '0;
      end else begin
        if (started) begin
          key_q[w]   <= start_key;
          state_q[w] <= begin_state(start_key);
        end
        if (written) begin
          state_q[w] <= wb_state;
        end
        if (restart[w]) begin
          state_q[w] <= begin_state(key_q[w]);
        end
      end
    end

    // answers wait here for the pipeline, at most one per walker
    always_ff @(posedge clk_i) begin
      if (vswc_resp_valid_i && vswc_resp_i.walker == WALKER_W'(w)) begin
        resp_q[w] <= '{
            bus_error: 1'b0,
            leaf_hit: vswc_resp_i.hit,
            table_hit: 1'b0,
            level: vswc_resp_i.level,
            size: SIZE_4K,
            perm: '0,
            pbmt: '0,
            global_map: vswc_resp_i.global_map,
            data: PTE_W'(vswc_resp_i.table_ppn)
        };
      end else if (gtlb_resp_valid_i && gtlb_resp_i.walker == WALKER_W'(w)) begin
        resp_q[w] <= '{
            bus_error: 1'b0,
            leaf_hit: gtlb_resp_i.leaf_hit,
            table_hit: gtlb_resp_i.table_hit,
            level: gtlb_resp_i.table_level,
            size: gtlb_resp_i.size,
            perm: gtlb_resp_i.perm,
            pbmt: gtlb_resp_i.pbmt,
            global_map: 1'b0,
            data: PTE_W'(gtlb_resp_i.leaf_hit ? gtlb_resp_i.ppn : gtlb_resp_i.table_ppn)
        };
      end else if (beat) begin
        resp_q[w] <= '{
            bus_error: r_i.resp == AXI_RESP_SLVERR || r_i.resp == AXI_RESP_DECERR,
            leaf_hit: 1'b0,
            table_hit: 1'b0,
            level: '0,
            size: SIZE_4K,
            perm: '0,
            pbmt: '0,
            global_map: 1'b0,
            data: r_i.data
        };
      end
    end

    // request payloads
    assign vswc_req[w] = '{
            walker: WALKER_W'(w),
            vmid_idx: key_q[w].vmid_idx,
            ctx_idx: key_q[w].ctx_idx,
            vpn: key_q[w].vpn
        };
    assign gtlb_req[w] = '{
            walker: WALKER_W'(w),
            vmid_idx: key_q[w].vmid_idx,
            gppn: state_q[w].gpa_ppn[GPPN_W-1:0]
        };
    assign ar_req[w] = '{
            id: AXI_ID_W'(w),
            addr: {state_q[w].read_word, 3'b000},
            len: AXI_LEN_SINGLE,
            size: AXI_SIZE_8,
            burst: AXI_BURST_INCR,
            prot: AXI_PROT_PTE,
            cache: AXI_CACHE_PTE
        };
  end

  // request ports
  dkt_walk_issue #(
    .WIDTH (NUM_WALKERS),
    .DATA_W($bits(vswc_req_t))
  ) u_vswc_issue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(want_vswc_q),
    .data_i(vswc_req),
    .taken_o(vswc_taken),
    .valid_o(vswc_req_valid_o),
    .ready_i(vswc_req_ready_i),
    .data_o(vswc_req_o),
    .answer_valid_i(vswc_resp_valid_i),
    .answer_index_i(vswc_resp_i.walker)
  );

  dkt_walk_issue #(
    .WIDTH (NUM_WALKERS),
    .DATA_W($bits(gtlb_req_t))
  ) u_gtlb_issue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(want_gtlb_q),
    .data_i(gtlb_req),
    .taken_o(gtlb_taken),
    .valid_o(gtlb_req_valid_o),
    .ready_i(gtlb_req_ready_i),
    .data_o(gtlb_req_o),
    .answer_valid_i(gtlb_resp_valid_i),
    .answer_index_i(gtlb_resp_i.walker)
  );

  dkt_walk_issue #(
    .WIDTH (NUM_WALKERS),
    .DATA_W($bits(axi_ar_t))
  ) u_read_issue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(want_read_q & ~poisoned_q),
    .data_i(ar_req),
    .taken_o(read_taken),
    .valid_o(ar_valid_o),
    .ready_i(ar_ready_i),
    .data_o(ar_o),
    .answer_valid_i(r_fire),
    .answer_index_i(r_i.id)
  );

  // fill log and commit
  dkt_walk_commit u_commit (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .commit_i         (commit_q),
    .taken_o          (commit_taken),
    .busy_o           (committing),
    .key_i            (key_q),
    .state_i          (state_q),
    .poisoned_i       (poisoned_q),
    .log_valid_i      (log_valid),
    .log_walker_i     (log_walker),
    .log_index_i      (log_index),
    .log_record_i     (log_record),
    .vswc_fill_valid_o(vswc_fill_valid_o),
    .vswc_fill_ready_i(vswc_fill_ready_i),
    .vswc_fill_o      (vswc_fill_o),
    .gtlb_fill_valid_o(gtlb_fill_valid_o),
    .gtlb_fill_ready_i(gtlb_fill_ready_i),
    .gtlb_fill_o      (gtlb_fill_o),
    .gwc_fill_valid_o (gwc_fill_valid_o),
    .gwc_fill_ready_i (gwc_fill_ready_i),
    .gwc_fill_o       (gwc_fill_o),
    .l2_fill_valid_o  (l2_fill_valid_o),
    .l2_fill_ready_i  (l2_fill_ready_i),
    .l2_fill_o        (l2_fill_o),
    .split_valid_o    (split_valid_o),
    .split_o          (split_o)
  );

  // results
  dkt_walk_done u_done (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .result_i    (result_q),
    .fenced_i    (poisoned_q | kill_hit | probe_hit),
    .key_i       (key_q),
    .state_i     (state_q),
    .taken_o     (done_taken),
    .holds_o     (done_holds),
    .done_valid_o(done_valid_o),
    .done_ready_i(done_ready_i),
    .done_o      (done_o)
  );

  // walker status
  assign walker_free_o = ~busy_q;
  assign walker_attach_ok_o = busy_q & ~poisoned_q;
  assign restart_hold_o = hold_q;

  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      walker_ref_o[w].valid = busy_q[w];
      walker_ref_o[w].vmid_idx = key_q[w].vmid_idx;
      walker_ref_o[w].ctx_idx = key_q[w].ctx_idx;
    end
  end

  // protocol
  `DKT_ASSERT(StartOnFreeWalker, start_fire |-> walker_free_o[start_i.walker])
  `DKT_ASSERT(NoIdentityWalk,
              start_fire |-> start_key.vs_mode != STAGE_BARE || start_key.g_mode != STAGE_BARE)
  `DKT_ASSERT(OneReadPerWalker, (read_taken & (wait_read_q | ~want_read_q)) == '0)
  `DKT_ASSERT(ArIdIsWalker, ar_valid_o |-> wait_read_q[ar_o.id])
  `DKT_ASSERT(ArSingleBeat, ar_valid_o |-> ar_o.len == AXI_LEN_SINGLE && ar_o.size == AXI_SIZE_8)
  `DKT_ASSERT(ArIncrBurst, ar_valid_o |-> ar_o.burst == AXI_BURST_INCR)
  `DKT_ASSERT(RBeatExpected, r_fire |-> wait_read_q[r_i.id])
  `DKT_ASSERT(RBeatLast, r_fire |-> r_i.last)
  `DKT_ASSERT(VswcAnswerExpected, vswc_resp_valid_i |-> wait_vswc_q[vswc_resp_i.walker])
  `DKT_ASSERT(GtlbAnswerExpected, gtlb_resp_valid_i |-> wait_gtlb_q[gtlb_resp_i.walker])
  `DKT_ASSERT(RReadyNeverDrops, r_ready_o |=> r_ready_o)

  // walker invariants
  `DKT_ASSERT(FreeMatchesBusy, walker_free_o == ~busy_q)
  `DKT_ASSERT(RequestsOnlyWhenBusy,
              ((event_q | want_vswc_q | want_gtlb_q | want_read_q) & ~busy_q) == '0)
  `DKT_ASSERT(WaitsOnlyWhenBusy,
              ((wait_vswc_q | wait_gtlb_q | wait_read_q | in_pipe) & ~busy_q) == '0)
  `DKT_ASSERT(ResultsOnlyWhenBusy,
              ((result_q | commit_q | committing | done_holds) & ~busy_q) == '0)

`ifndef SYNTHESIS
  logic finishing;

  assign finishing = wb_valid && wb_next == NEXT_DONE;

  `DKT_ASSERT(NoCommitFromFault,
              finishing && wb_state.fault_point != FAULT_AT_NONE |-> !commit_d[wb_walker])
  `DKT_ASSERT(NoCommitFromPoisoned, finishing && poisoned_q[wb_walker] |-> !commit_d[wb_walker])
`endif

  // restart counts
`ifndef SYNTHESIS
  logic [NUM_WALKERS-1:0] limit_reached;
  logic [NUM_WALKERS-1:0] counted;

  always_comb begin
    for (int w = 0; w < NUM_WALKERS; w++) begin
      limit_reached[w] = restarts_q[w] == RESTART_W'(RESTART_LIMIT);
      counted[w] = restarts_q[w] != '0;
    end
  end

  `DKT_ASSERT(HoldMatchesCounts, restart_hold_o == (limit_reached != '0))
  `DKT_ASSERT(CountsOnlyWhenBusy, (counted & ~busy_q) == '0)
`endif

  `DKT_ASSERT_KNOWN(HoldKnown, restart_hold_o)

  for (genvar w = 0; w < NUM_WALKERS; w++) begin : g_walker_check
    `DKT_ASSERT_ONEHOT0(OneStepAtATime, {
                        event_q[w],
                        want_vswc_q[w],
                        want_gtlb_q[w],
                        want_read_q[w],
                        wait_vswc_q[w],
                        wait_gtlb_q[w],
                        wait_read_q[w],
                        in_pipe[w],
                        finished_q[w]
                        })
    `DKT_ASSERT(GtlbGpaInRange, want_gtlb_q[w] |-> state_q[w].gpa_ppn[PPN_W-1:GPPN_W] == '0)
    `DKT_ASSERT(FreedWhenIdle,
                busy_q[w] && !busy_d[w] |-> !event_q[w] && !result_q[w]
                               && !commit_q[w] && !committing[w] && !done_holds[w])
  end

  `DKT_ASSERT_KNOWN(StartReadyKnown, start_ready_o)
  `DKT_ASSERT_KNOWN(FreeKnown, walker_free_o)
  `DKT_ASSERT_KNOWN(AttachKnown, walker_attach_ok_o)
  `DKT_ASSERT_KNOWN(RefKnown, walker_ref_o)
  `DKT_ASSERT_KNOWN(CtxReadKnown, ctx_read_idx_o)
  `DKT_ASSERT_KNOWN(ArValidKnown, ar_valid_o)
  `DKT_ASSERT(ArKnown, ar_valid_o |-> !$isunknown(ar_o))
  `DKT_ASSERT_KNOWN(RReadyKnown, r_ready_o)
  `DKT_ASSERT_KNOWN(VswcValidKnown, {vswc_req_valid_o, vswc_fill_valid_o})
  `DKT_ASSERT(VswcKnown, vswc_req_valid_o |-> !$isunknown(vswc_req_o))
  `DKT_ASSERT(VswcFillKnown, vswc_fill_valid_o |-> !$isunknown(vswc_fill_o))
  `DKT_ASSERT_KNOWN(GtlbValidKnown, {gtlb_req_valid_o, gtlb_fill_valid_o, gwc_fill_valid_o})
  `DKT_ASSERT(GtlbKnown, gtlb_req_valid_o |-> !$isunknown(gtlb_req_o))
  `DKT_ASSERT(GtlbFillKnown, gtlb_fill_valid_o |-> !$isunknown(gtlb_fill_o))
  `DKT_ASSERT(GwcFillKnown, gwc_fill_valid_o |-> !$isunknown(gwc_fill_o))
  `DKT_ASSERT_KNOWN(L2ValidKnown, {l2_fill_valid_o, split_valid_o})
  `DKT_ASSERT(L2FillKnown, l2_fill_valid_o |-> !$isunknown(l2_fill_o))
  `DKT_ASSERT(SplitKnown, split_valid_o |-> !$isunknown(split_o))

endmodule

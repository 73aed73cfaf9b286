`include "dkt_assert.svh"

module dkt_walk_step
  import dkt_pkg::*;
  import dkt_pte_pkg::*;
  import dkt_walk_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // event picked this cycle
  input logic                         event_valid_i,
  input logic          [WALKER_W-1:0] event_walker_i,
  input walker_key_t                  event_key_i,
  input walker_state_t                event_state_i,
  input walker_resp_t                 event_resp_i,
  input vs_need_t                     event_need_i,

  // only the epochs are recorded here
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_state_t ctx_state_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // write-back of the walker
  output logic                         wb_valid_o,
  output logic          [WALKER_W-1:0] wb_walker_o,
  output next_e                        wb_next_o,
  output logic                         wb_begin_o,
  output walker_state_t                wb_state_o,

  // fill log write
  output logic                           log_valid_o,
  output logic         [   WALKER_W-1:0] log_walker_o,
  output logic         [LOG_INDEX_W-1:0] log_index_o,
  output fill_record_t                   log_record_o,

  // walkers inside the pipeline
  output logic [NUM_WALKERS-1:0] busy_o
);

  logic                         check_valid_q;
  logic          [WALKER_W-1:0] check_walker_q;
  walker_key_t                  check_key_q;
  walker_state_t                check_state_q;
  walker_resp_t                 check_resp_q;
  vs_need_t                     check_need_q;
  logic                         check_g_stage;
  logic                         check_read;

  logic                         decide_valid_q;
  logic                         decide_valid;
  logic          [WALKER_W-1:0] decide_walker_q;
  walker_key_t                  decide_key_q;
  walker_state_t                decide_state_q;
  walker_resp_t                 decide_resp_q;
  vs_need_t                     decide_need_q;
  pte_result_t                  decide_pte;

  walker_state_t                next_state;
  next_e                        next;
  fill_record_t                 record;
  logic                         record_valid;

  // check stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= event_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_valid_i) begin
      check_walker_q <= event_walker_i;
      check_key_q    <= event_key_i;
      check_state_q  <= event_state_i;
      check_resp_q   <= event_resp_i;
      check_need_q   <= event_need_i;
    end
  end

  assign check_g_stage = check_state_q.step == STEP_G_READ;

  // Only a read step carries a beat. The first event of a walker after reset finds its answer
  // register never written, so dkt_pte must not see it as valid.
  assign check_read = check_g_stage || check_state_q.step == STEP_VS_READ;

  dkt_pte u_pte (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (check_valid_q && check_read),
    .pte_i      (check_resp_q.data),
    .bus_error_i(check_resp_q.bus_error),
    .level_i    (check_g_stage ? check_state_q.g_level : check_state_q.vs_level),
    .g_stage_i  (check_g_stage),
    .page_i     (check_g_stage ? check_state_q.gpa_ppn : PPN_W'(check_key_q.vpn)),
    .valid_o    (decide_valid),
    .result_o   (decide_pte)
  );

  // decide stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_valid_q <= 1'b0;
    end else begin
      decide_valid_q <= check_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      decide_walker_q <= check_walker_q;
      decide_key_q    <= check_key_q;
      decide_state_q  <= check_state_q;
      decide_resp_q   <= check_resp_q;
      decide_need_q   <= check_need_q;
    end
  end

  always_comb begin
    walker_key_t key;
    walker_state_t state;
    // dkt_pte has checked the beat, this stage reads only its attribute bits
    /* verilator lint_off UNUSEDSIGNAL */
    walker_resp_t resp;
    pte_t pte;
    /* verilator lint_on UNUSEDSIGNAL */
    logic vs_active;
    logic g_active;
    logic sv48x4;
    logic [1:0] vs_root_level;
    logic [1:0] g_root_level;
    logic [1:0] level_below;
    logic [PPN_W-1:0] resp_ppn;
    fault_point_e g_point;
    page_size_e vs_span;

    level_below = '0;
    key = decide_key_q;
    state = decide_state_q;
    resp = decide_resp_q;
    pte = pte_t'(resp.data);
    vs_active = key.vs_mode != STAGE_BARE;
    g_active = key.g_mode != STAGE_BARE;
    sv48x4 = key.g_mode == STAGE_SV48;
    vs_root_level = root_level(key.vs_mode);
    g_root_level = root_level(key.g_mode);
    resp_ppn = resp.data[PPN_W-1:0];
    g_point = state.final_g ? FAULT_AT_FINAL_G : FAULT_AT_VS;

    next_state = state;
    next = NEXT_DONE;
    record = '0;
    record_valid = 1'b0;
    record.gppn = state.gpa_ppn[GPPN_W-1:0];
    record.g_level = state.g_level;
    record.g_table_ppn = state.read_word[WORD_W-1:INDEX_W];
    record.vs_level = state.vs_level;

    unique case (state.step)
      STEP_BEGIN: begin
        next_state = begin_state(key);
        next_state.epoch.vs_epoch = ctx_state_i.vs_epoch[key.vmid_idx];
        next_state.epoch.ctx_epoch = ctx_state_i.ctx_epoch[key.ctx_idx];
        next_state.g_epoch = ctx_state_i.g_epoch[key.vmid_idx];
        if (vs_active) begin
          next_state.step = STEP_VSWC;
          next = NEXT_VSWC;
        end else begin
          next_state.gpa_ppn = PPN_W'(key.vpn);
          next_state.final_g = 1'b1;
          if (gpa_out_of_range(next_state.gpa_ppn, sv48x4)) begin
            next_state.fault_point = FAULT_AT_FINAL_G;
            next_state.fault_class = FAULT_GUEST_PAGE;
          end else begin
            next_state.step = STEP_GTLB;
            next = NEXT_GTLB;
          end
        end
      end

      STEP_VSWC: begin
        if (resp.leaf_hit) begin
          next_state.global_map = resp.global_map;
          next_state.vs_level = resp.level;
          next_state.read_word = vs_word(resp_ppn, key.vpn, resp.level);
          next_state.step = STEP_VS_READ;
          next = NEXT_READ;
        end else begin
          next_state.vs_level = vs_root_level;
          next_state.gpa_ppn  = key.vs_root;
          if (!g_active) begin
            next_state.read_word = vs_word(key.vs_root, key.vpn, vs_root_level);
            next_state.step = STEP_VS_READ;
            next = NEXT_READ;
          end else if (gpa_out_of_range(key.vs_root, sv48x4)) begin
            next_state.fault_point = FAULT_AT_VS;
            next_state.fault_class = FAULT_GUEST_PAGE;
            next_state.fault_implicit = 1'b1;
          end else begin
            next_state.step = STEP_GTLB;
            next = NEXT_GTLB;
          end
        end
      end

      STEP_GTLB: begin
        if (resp.leaf_hit) begin
          if (state.final_g) begin
            next_state.host_ppn = resp_ppn;
            next_state.g_size   = resp.size;
            next_state.g_perm   = resp.perm;
            next_state.g_pbmt   = resp.pbmt;
          end else if (!g_allows_implicit(resp.perm)) begin
            next_state.fault_point = FAULT_AT_VS;
            next_state.fault_class = FAULT_GUEST_PAGE;
            next_state.fault_implicit = 1'b1;
          end else begin
            record.vs_table = 1'b1;
            record.host_ppn = resp_ppn;
            record_valid = 1'b1;
            next_state.read_word = vs_word(resp_ppn, key.vpn, state.vs_level);
            next_state.step = STEP_VS_READ;
            next = NEXT_READ;
          end
        end else begin
          next_state.g_descended = 1'b0;
          next_state.step = STEP_G_READ;
          next = NEXT_READ;
          if (resp.table_hit) begin
            next_state.g_level = resp.level;
            next_state.read_word =
                pte_word(resp_ppn, g_index(state.gpa_ppn, resp.level, resp.level == g_root_level));
          end else begin
            next_state.g_level = g_root_level;
            next_state.read_word = pte_word(key.g_root, g_index(state.gpa_ppn, g_root_level, 1'b1));
          end
        end
      end

      STEP_G_READ: begin
        level_below = state.g_level - 2'd1;
        if (decide_pte.fault) begin
          next_state.fault_point = g_point;
          next_state.fault_class = decide_pte.fault_class;
          next_state.fault_implicit = !state.final_g && decide_pte.fault_class == FAULT_GUEST_PAGE;
        end else if (!decide_pte.leaf) begin
          next_state.g_level = level_below;
          next_state.g_descended = 1'b1;
          next_state.read_word =
              pte_word(decide_pte.page, g_index(state.gpa_ppn, level_below, 1'b0));
          next = NEXT_READ;
        end else begin
          record.g_leaf   = 1'b1;
          record.g_table  = state.g_descended;
          record.host_ppn = decide_pte.page;
          record.g_size   = decide_pte.size;
          record.g_perm   = '{r: pte.r, w: pte.w, x: pte.x, d: pte.d};
          record.g_pbmt   = pte.pbmt;
          if (state.final_g) begin
            record_valid = 1'b1;
            next_state.host_ppn = decide_pte.page;
            next_state.g_size = decide_pte.size;
            next_state.g_perm = record.g_perm;
            next_state.g_pbmt = pte.pbmt;
          end else if (!g_allows_implicit(record.g_perm)) begin
            next_state.fault_point = FAULT_AT_VS;
            next_state.fault_class = FAULT_GUEST_PAGE;
            next_state.fault_implicit = 1'b1;
          end else begin
            record.vs_table = 1'b1;
            record_valid = 1'b1;
            next_state.read_word = vs_word(decide_pte.page, key.vpn, state.vs_level);
            next_state.step = STEP_VS_READ;
            next = NEXT_READ;
          end
        end
      end

      // vs pte read
      default: begin
        level_below = state.vs_level - 2'd1;
        if (decide_pte.fault) begin
          next_state.fault_point = FAULT_AT_VS;
          next_state.fault_class = decide_pte.fault_class;
        end else if (!decide_pte.leaf) begin
          next_state.global_map = state.global_map || pte.g;
          next_state.vs_level = level_below;
          next_state.gpa_ppn = decide_pte.page;
          if (!g_active) begin
            record.vs_table = 1'b1;
            record.vs_level = level_below;
            record.host_ppn = decide_pte.page;
            record_valid = 1'b1;
            next_state.read_word = vs_word(decide_pte.page, key.vpn, level_below);
            next = NEXT_READ;
          end else if (gpa_out_of_range(decide_pte.page, sv48x4)) begin
            next_state.fault_point = FAULT_AT_VS;
            next_state.fault_class = FAULT_GUEST_PAGE;
            next_state.fault_implicit = 1'b1;
          end else begin
            next_state.final_g = 1'b0;
            next_state.step = STEP_GTLB;
            next = NEXT_GTLB;
          end
        end else begin
          next_state.global_map = state.global_map || pte.g;
          next_state.leaf_seen = 1'b1;
          next_state.vs_size = decide_pte.size;
          next_state.vs_perm = '{r: pte.r, w: pte.w, x: pte.x, u: pte.u, d: pte.d};
          next_state.vs_pbmt = pte.pbmt;
          next_state.gpa_ppn = decide_pte.page;
          if (!g_active) begin
            next_state.host_ppn = decide_pte.page;
          end else if (!vs_need_allows(decide_need_q, next_state.vs_perm)) begin
            next_state.fault_point = FAULT_AT_VS_PERM;
            next_state.fault_class = FAULT_PAGE;
          end else if (gpa_out_of_range(decide_pte.page, sv48x4)) begin
            next_state.fault_point = FAULT_AT_FINAL_G;
            next_state.fault_class = FAULT_GUEST_PAGE;
          end else begin
            next_state.final_g = 1'b1;
            next_state.step = STEP_GTLB;
            next = NEXT_GTLB;
          end
        end
      end
    endcase

    // combined page, never above 1G
    vs_span = vs_active ? next_state.vs_size : SIZE_512G;
    next_state.size = smaller_size(vs_span, next_state.g_size);
    if (next_state.size == SIZE_512G) begin
      next_state.size = SIZE_1G;
    end
    if (!vs_active) begin
      next_state.vs_size = next_state.size;
    end

    // a table record carries the g bits of the vs pointers down to its table
    record.global_map = next_state.global_map;
    if (record_valid) begin
      next_state.log_count = state.log_count + 1'b1;
    end
  end

  assign wb_valid_o   = decide_valid_q;
  assign wb_walker_o  = decide_walker_q;
  assign wb_next_o    = next;
  assign wb_begin_o   = decide_state_q.step == STEP_BEGIN;
  assign wb_state_o   = next_state;

  assign log_valid_o  = decide_valid_q && record_valid;
  assign log_walker_o = decide_walker_q;
  assign log_index_o  = LOG_INDEX_W'(decide_state_q.log_count);
  assign log_record_o = record;

  always_comb begin
    busy_o = '0;
    if (check_valid_q) begin
      busy_o[check_walker_q] = 1'b1;
    end
    if (decide_valid_q) begin
      busy_o[decide_walker_q] = 1'b1;
    end
  end

  `DKT_ASSERT(
      PteStageAligned,
      decide_valid == (decide_valid_q && decide_state_q.step inside {STEP_G_READ, STEP_VS_READ}))
  `DKT_ASSERT(WalkerOncePerPipe,
              check_valid_q && decide_valid_q |-> check_walker_q != decide_walker_q)
  `DKT_ASSERT(LogNotFull, log_valid_o |-> decide_state_q.log_count < LOG_COUNT_W'(LOG_DEPTH))
  `DKT_ASSERT(GFillGpaInRange,
              log_valid_o && record.g_leaf |-> decide_state_q.gpa_ppn[PPN_W-1:GPPN_W] == '0)
  `DKT_ASSERT(NoReadAfterFault,
              wb_valid_o && next_state.fault_point != FAULT_AT_NONE |-> wb_next_o == NEXT_DONE)
  `DKT_ASSERT(
      ImplicitIsGuestPage,
      wb_valid_o && next_state.fault_implicit |-> next_state.fault_class == FAULT_GUEST_PAGE)
  `DKT_ASSERT(ImplicitAtVs,
              wb_valid_o && next_state.fault_implicit |-> next_state.fault_point == FAULT_AT_VS)
  `DKT_ASSERT(VsPermAtTwoStageLeaf,
              wb_valid_o && next_state.fault_point == FAULT_AT_VS_PERM
              |-> decide_key_q.g_mode != STAGE_BARE && next_state.leaf_seen)
  `DKT_ASSERT_KNOWN(WriteBackKnown, wb_valid_o)
  `DKT_ASSERT(WriteBackDataKnown, wb_valid_o |-> !$isunknown({wb_walker_o, wb_next_o}))

endmodule

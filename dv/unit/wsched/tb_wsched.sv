module tb_wsched;

  import dkt_pkg::*;

  localparam int MAX_CYCLES = 200000;
  localparam int DRAIN_CYCLES = 20000;
  localparam int SLOT_TIMEOUT = 10000;
  localparam int START_TIMEOUT = 4;
  localparam int MAX_ERRORS = 10;
  localparam int NUM_CTX_KEYS = 8;
  localparam int NUM_VPN_KEYS = 64;

  typedef enum int {
    WALKER_FREE,
    WALKER_BUSY,
    WALKER_FINISHED,
    WALKER_RELEASE
  } walker_state_e;

  typedef enum int {
    SLOT_FREE,
    SLOT_LANE,
    SLOT_WAIT
  } slot_state_e;

  typedef struct {
    int id;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic [VPN_W-1:0] vpn;
    logic [VMID_IDX_W-1:0] vmid_idx;
  } queue_entry_t;

  typedef struct {
    int traffic_cycles;
    int miss_per_mille;
    int ctx_count;
    int vpn_count;
    int burst_per_mille;
    int start_ready_per_mille;
    int latency_min;
    int latency_max;
    int poison_per_mille;
    int poison_max;
    int done_hold_per_mille;
    int release_max;
    int stall_period;
    int stall_length;
    int reset_period;
    int min_four_merge;
    int min_full_refusal;
    int min_full_attach;
    int min_poison_alloc;
    int min_done_key;
    int min_walker_attach;
    int min_most_passed;
    int min_first_access;
    int min_resets;
    int need_change_per_mille;
    int min_start_join;
    int min_need_walks;
    int min_need_changes;
    int force_per_mille;
    int busy_key_per_mille;
    int min_forced;
    int min_forced_beside_walker;
    int min_forced_on_pending;
    int min_forced_after_forced;
    int min_forced_after_leader;
    int min_forced_past_walker_lane;
    int min_forced_needs;
  } knobs_t;

  typedef struct {
    int cycle;
    vs_need_t seen;
    vs_need_t [NUM_SLOTS-1:0] slot_need;
  } need_record_t;

  logic clk;
  logic rst_n;

  // dut ports
  logic [MISS_LANES-1:0] miss_valid;
  logic [MISS_LANES-1:0] miss_ready;
  miss_req_t [MISS_LANES-1:0] miss;
  logic start_valid;
  logic start_ready;
  walk_start_t start;
  logic [NUM_WALKERS-1:0] walker_free;
  logic [NUM_WALKERS-1:0] walker_attach_ok;
  logic done_valid;
  logic done_ready;
  walk_done_t done;
  walk_bcast_t bcast;
  ctx_ref_t [PENDING_DEPTH-1:0] pending_ref;
  vs_need_t [NUM_SLOTS-1:0] slot_need;
  vs_need_t [NUM_WALKERS-1:0] walker_need;

  dkt_wsched u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .miss_valid_i      (miss_valid),
    .miss_ready_o      (miss_ready),
    .miss_i            (miss),
    .start_valid_o     (start_valid),
    .start_ready_i     (start_ready),
    .start_o           (start),
    .walker_free_i     (walker_free),
    .walker_attach_ok_i(walker_attach_ok),
    .slot_need_i       (slot_need),
    .walker_need_o     (walker_need),
    .done_valid_i      (done_valid),
    .done_ready_o      (done_ready),
    .done_i            (done),
    .bcast_o           (bcast),
    .pending_ref_o     (pending_ref)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  knobs_t knobs;
  string test_name;
  longint unsigned rng_state;
  longint unsigned need_rng_state;
  longint unsigned force_rng_state;
  int cycle;
  int since_reset;
  int reset_left;
  int errors;
  bit traffic_on;

  // key space
  logic [CTX_IDX_W-1:0] ctx_table[NUM_CTX_KEYS];
  logic [VMID_IDX_W-1:0] vmid_table[NUM_CTX_KEYS];
  logic [VPN_W-1:0] vpn_table[NUM_VPN_KEYS];

  // lane model
  bit lane_busy[MISS_LANES];
  int lane_passed[MISS_LANES];
  int first_lane;
  miss_req_t lane_miss[MISS_LANES];

  // walker model
  walker_state_e walker_state[NUM_WALKERS];
  int walker_left[NUM_WALKERS];
  bit walker_poisoned[NUM_WALKERS];
  int walker_poison_left[NUM_WALKERS];
  int walker_serial[NUM_WALKERS];
  logic [CTX_IDX_W-1:0] walker_ctx[NUM_WALKERS];
  logic [VPN_W-1:0] walker_vpn[NUM_WALKERS];
  logic [VMID_IDX_W-1:0] walker_vmid[NUM_WALKERS];
  bit done_held;
  int done_walker;
  int walker_start_cycle[NUM_WALKERS];
  need_record_t need_history[NUM_WALKERS][$];

  // scoreboard
  queue_entry_t pending_queue[$];
  int next_entry_id;
  int next_serial;
  walk_result_t serial_result[int];
  slot_state_e slot_state[NUM_SLOTS];
  logic [CTX_IDX_W-1:0] slot_ctx[NUM_SLOTS];
  logic [VPN_W-1:0] slot_vpn[NUM_SLOTS];
  int slot_since[NUM_SLOTS];
  int slot_tokens[NUM_SLOTS][$];
  bit slot_forced[NUM_SLOTS];
  int slot_first_serial[NUM_SLOTS];
  bit start_was_stalled;
  walk_start_t stalled_start;
  int start_wait;

  // walker masks due in the next cycle
  vs_need_t need_least[NUM_WALKERS];
  vs_need_t need_most[NUM_WALKERS];
  logic [NUM_SLOTS-1:0] need_slots[NUM_WALKERS];
  vs_need_t [NUM_SLOTS-1:0] need_last;

  // statistics
  int count_misses;
  int count_walker_attach;
  int count_pending_attach;
  int count_allocs;
  int count_starts;
  int count_dones;
  int count_four_merge;
  int count_full_refusal;
  int count_full_attach;
  int count_poison_alloc;
  int count_done_key;
  int count_resets;
  int count_most_passed;
  int count_first_access;
  int count_start_join;
  int count_need_checks;
  int count_need_open;
  int count_need_walks;
  int count_need_changes;
  int count_forced;
  int count_forced_beside_walker;
  int count_forced_on_pending;
  int count_forced_after_forced;
  int count_forced_after_leader;
  int count_forced_past_walker_lane;
  int count_forced_needs;

  // random numbers, one xorshift step on the generator given
  function automatic int unsigned draw_below(ref longint unsigned state, input int unsigned limit);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return limit == 0 ? 0 : int'(state % longint'(limit));
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return draw_below(rng_state, limit);
  endfunction

  // The masks draw from a generator of their own, so that they leave the traffic of every
  // seed as it was.
  function automatic int unsigned need_below(int unsigned limit);
    return draw_below(need_rng_state, limit);
  endfunction

  // force flags and busy keys draw from a third generator, for the same reason
  function automatic int unsigned force_below(int unsigned limit);
    return draw_below(force_rng_state, limit);
  endfunction

  // mostly one class, so that the union of merged slots shows which ones were taken
  function automatic vs_need_t random_need();
    int unsigned kind;

    kind = need_below(10);
    if (kind == 0) return '0;
    if (kind < 7) return vs_need_t'(1) << need_below(VS_NEED_W);
    return vs_need_t'(need_below(1 << VS_NEED_W));
  endfunction

  function automatic bit chance(int per_mille);
    return random_below(1000) < per_mille;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_below(high - low + 1));
  endfunction

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // test selection
  function automatic void set_knobs();
    knobs = '{
        traffic_cycles: 20000,
        miss_per_mille: 400,
        ctx_count: 2,
        vpn_count: 4,
        burst_per_mille: 0,
        start_ready_per_mille: 800,
        latency_min: 2,
        latency_max: 40,
        poison_per_mille: 2,
        poison_max: 12,
        done_hold_per_mille: 200,
        release_max: 2,
        stall_period: 0,
        stall_length: 0,
        reset_period: 0,
        min_four_merge: 0,
        min_full_refusal: 0,
        min_full_attach: 0,
        min_poison_alloc: 0,
        min_done_key: 1,
        min_walker_attach: 1,
        min_most_passed: 0,
        min_first_access: 0,
        min_resets: 0,
        need_change_per_mille: 300,
        min_start_join: 0,
        min_need_walks: 100,
        min_need_changes: 100,
        force_per_mille: 0,
        busy_key_per_mille: 0,
        min_forced: 0,
        min_forced_beside_walker: 0,
        min_forced_on_pending: 0,
        min_forced_after_forced: 0,
        min_forced_after_leader: 0,
        min_forced_past_walker_lane: 0,
        min_forced_needs: 0
    };

    case (test_name)
      "merge_random": begin
      end
      "wide_keys": begin
        knobs.ctx_count = 8;
        knobs.vpn_count = 64;
        knobs.miss_per_mille = 700;
        knobs.latency_max = 120;
        knobs.min_full_refusal = 10;
        knobs.min_most_passed = MISS_LANES - 1;
        knobs.min_done_key = 0;
      end
      "four_lane_merge": begin
        knobs.ctx_count = 4;
        knobs.vpn_count = 16;
        knobs.burst_per_mille = 300;
        knobs.miss_per_mille = 100;
        knobs.min_four_merge = 100;
      end
      "queue_full": begin
        knobs.ctx_count = 6;
        knobs.vpn_count = 8;
        knobs.miss_per_mille = 600;
        knobs.stall_period = 600;
        knobs.stall_length = 300;
        knobs.min_full_refusal = 50;
        knobs.min_full_attach = 20;
      end
      "poison": begin
        knobs.ctx_count = 2;
        knobs.vpn_count = 6;
        knobs.poison_per_mille = 60;
        knobs.poison_max = 30;
        knobs.min_poison_alloc = 20;
      end
      "backpressure": begin
        knobs.ctx_count = 3;
        knobs.vpn_count = 8;
        knobs.miss_per_mille = 600;
        knobs.start_ready_per_mille = 300;
        knobs.done_hold_per_mille = 700;
        knobs.release_max = 6;
      end
      "need_masks": begin
        knobs.ctx_count = 2;
        knobs.vpn_count = 6;
        knobs.miss_per_mille = 500;
        knobs.burst_per_mille = 150;
        knobs.start_ready_per_mille = 250;
        knobs.latency_max = 60;
        knobs.need_change_per_mille = 1000;
        knobs.min_four_merge = 100;
        knobs.min_start_join = 50;
        knobs.min_walker_attach = 500;
        knobs.min_need_changes = 50000;
      end
      "forced_misses": begin
        knobs.ctx_count = 2;
        knobs.vpn_count = 3;
        knobs.miss_per_mille = 450;
        knobs.burst_per_mille = 250;
        knobs.start_ready_per_mille = 400;
        knobs.latency_max = 60;
        knobs.force_per_mille = 450;
        knobs.busy_key_per_mille = 400;
        knobs.min_forced = 2000;
        knobs.min_forced_beside_walker = 300;
        knobs.min_forced_on_pending = 300;
        knobs.min_forced_after_forced = 50;
        knobs.min_forced_after_leader = 20;
        knobs.min_forced_past_walker_lane = 20;
        knobs.min_forced_needs = 5000;
      end
      "forced_full": begin
        knobs.ctx_count = 6;
        knobs.vpn_count = 8;
        knobs.miss_per_mille = 600;
        knobs.stall_period = 600;
        knobs.stall_length = 300;
        knobs.force_per_mille = 450;
        knobs.busy_key_per_mille = 400;
        knobs.min_full_refusal = 50;
        knobs.min_full_attach = 20;
        knobs.min_forced = 2000;
        knobs.min_forced_beside_walker = 100;
        knobs.min_forced_on_pending = 100;
      end
      "forced_reset": begin
        knobs.ctx_count = 3;
        knobs.vpn_count = 8;
        knobs.miss_per_mille = 600;
        knobs.reset_period = 1700;
        knobs.force_per_mille = 450;
        knobs.busy_key_per_mille = 400;
        knobs.min_resets = 10;
        knobs.min_first_access = 10;
        knobs.min_forced = 2000;
        knobs.min_forced_beside_walker = 100;
      end
      "reset_traffic": begin
        knobs.ctx_count = 3;
        knobs.vpn_count = 8;
        knobs.miss_per_mille = 600;
        knobs.reset_period = 1700;
        knobs.min_resets = 10;
        knobs.min_first_access = 10;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
  endfunction

  function automatic void build_keys();
    // distinct contexts, pairs of them one bit apart
    for (int index = 0; index < NUM_CTX_KEYS; index++) begin
      vmid_table[index] = VMID_IDX_W'(random_below(1 << VMID_IDX_W));
      ctx_table[index] = index % 2 == 1 ? ctx_table[index-1] ^ CTX_IDX_W'(1 << (index % CTX_IDX_W))
                                        : CTX_IDX_W'(index * 17 + 3);
    end

    for (int index = 0; index < NUM_VPN_KEYS; index++) begin
      vpn_table[index] = VPN_W'({random_below(1 << 30), 8'(index)});
    end
    vpn_table[1] = vpn_table[0] ^ (VPN_W'(1) << (VPN_W - 1));
  endfunction

  // model reset
  function automatic void clear_model();
    for (int lane = 0; lane < MISS_LANES; lane++) begin
      lane_busy[lane]   = 1'b0;
      lane_passed[lane] = 0;
    end
    first_lane = 0;
    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      walker_state[walker] = WALKER_FREE;
      walker_poisoned[walker] = 1'b0;
      need_history[walker].delete();
      need_least[walker] = '0;
      need_most[walker]  = '0;
      need_slots[walker] = '0;
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_state[slot] = SLOT_FREE;
      slot_tokens[slot].delete();
    end
    pending_queue.delete();
    done_held = 1'b0;
    start_was_stalled = 1'b0;
    start_wait = 0;
  endfunction

  function automatic bit walker_attachable(int walker);
    return (walker_state[walker] == WALKER_BUSY || walker_state[walker] == WALKER_FINISHED)
        && !walker_poisoned[walker];
  endfunction

  // a walker whose result is taken in this cycle takes no new miss
  function automatic bit walker_open(int walker);
    return walker_attachable(walker) && !(done_valid && done_ready && walker == done_walker);
  endfunction

  function automatic bit walker_holds(int walker, miss_req_t request);
    return walker_ctx[walker] == request.ctx_idx && walker_vpn[walker] == request.vpn;
  endfunction

  // walkers
  function automatic void advance_walkers();
    int finished[$];

    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      case (walker_state[walker])
        WALKER_BUSY, WALKER_FINISHED: begin
          if (walker_poisoned[walker]) begin
            walker_poison_left[walker]--;
            if (walker_poison_left[walker] <= 0) begin
              walker_poisoned[walker] = 1'b0;
              if (walker_state[walker] == WALKER_BUSY) begin
                walker_left[walker] = random_range(knobs.latency_min, knobs.latency_max);
              end
            end
          end else if (chance(knobs.poison_per_mille)) begin
            walker_poisoned[walker] = 1'b1;
            walker_poison_left[walker] = random_range(1, knobs.poison_max);
          end else if (walker_state[walker] == WALKER_BUSY) begin
            walker_left[walker]--;
            if (walker_left[walker] <= 0) begin
              walker_state[walker] = WALKER_FINISHED;
            end
          end
        end
        WALKER_RELEASE: begin
          walker_left[walker]--;
          if (walker_left[walker] <= 0) begin
            walker_state[walker] = WALKER_FREE;
          end
        end
        default: begin
        end
      endcase
    end

    // a walk poisoned after its last read may still answer
    if (!done_held && !chance(knobs.done_hold_per_mille)) begin
      for (int walker = 0; walker < NUM_WALKERS; walker++) begin
        if (walker_state[walker] == WALKER_FINISHED) begin
          finished.push_back(walker);
        end
      end
      if (finished.size() > 0) begin
        done_walker = finished[random_below(finished.size())];
        done_held   = 1'b1;
      end
    end
  endfunction

  // lanes
  function automatic int take_slot();
    int free_slots[$];

    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_state[slot] == SLOT_FREE) begin
        free_slots.push_back(slot);
      end
    end
    if (free_slots.size() == 0) begin
      return -1;
    end
    return free_slots[random_below(free_slots.size())];
  endfunction

  function automatic bit draw_force();
    return knobs.force_per_mille > 0 && force_below(1000) < knobs.force_per_mille;
  endfunction

  function automatic void load_lane(int lane, int slot, int ctx_key, int vpn_key);
    lane_busy[lane] = 1'b1;
    slot_state[slot] = SLOT_LANE;
    lane_miss[lane] = '{
        core: CORE_W'(slot / L1_SLOTS),
        slot: SLOT_W'(slot % L1_SLOTS),
        vpn: vpn_table[vpn_key],
        vmid_idx: vmid_table[ctx_key],
        ctx_idx: ctx_table[ctx_key],
        force_walk: draw_force()
    };

    // the key of a running walk, to meet it with forced and unforced misses
    if (knobs.busy_key_per_mille > 0 && force_below(1000) < knobs.busy_key_per_mille) begin
      int busy[$];

      for (int walker = 0; walker < NUM_WALKERS; walker++) begin
        if (walker_state[walker] inside {WALKER_BUSY, WALKER_FINISHED}) busy.push_back(walker);
      end
      if (busy.size() > 0) begin
        int walker = busy[force_below(busy.size())];

        lane_miss[lane].ctx_idx = walker_ctx[walker];
        lane_miss[lane].vpn = walker_vpn[walker];
        lane_miss[lane].vmid_idx = walker_vmid[walker];
      end
    end
  endfunction

  function automatic void generate_lanes();
    bit all_idle;
    int ctx_key;
    int vpn_key;
    int slot;

    if (!traffic_on) begin
      return;
    end

    all_idle = 1'b1;
    for (int lane = 0; lane < MISS_LANES; lane++) begin
      all_idle &= !lane_busy[lane];
    end

    // same key on every lane
    if (all_idle && chance(knobs.burst_per_mille)) begin
      ctx_key = int'(random_below(knobs.ctx_count));
      vpn_key = int'(random_below(knobs.vpn_count));
      for (int lane = 0; lane < MISS_LANES; lane++) begin
        slot = take_slot();
        if (slot >= 0) begin
          load_lane(lane, slot, ctx_key, vpn_key);
          if (lane > 0 && lane_busy[0]) begin
            lane_miss[lane].ctx_idx  = lane_miss[0].ctx_idx;
            lane_miss[lane].vpn      = lane_miss[0].vpn;
            lane_miss[lane].vmid_idx = lane_miss[0].vmid_idx;
          end
        end
      end
      return;
    end

    for (int lane = 0; lane < MISS_LANES; lane++) begin
      if (!lane_busy[lane] && chance(knobs.miss_per_mille)) begin
        slot = take_slot();
        if (slot >= 0) begin
          load_lane(lane, slot, int'(random_below(knobs.ctx_count)), int'(random_below(
                    knobs.vpn_count)));
        end
      end
    end
  endfunction

  function automatic bit in_stall();
    return knobs.stall_period > 0 && traffic_on
        && (cycle % knobs.stall_period) < knobs.stall_length;
  endfunction

  function automatic void drive_inputs();
    for (int lane = 0; lane < MISS_LANES; lane++) begin
      miss_valid[lane] = lane_busy[lane];
      // an idle lane shows either its last miss or noise
      if (lane_busy[lane] || chance(500)) begin
        miss[lane] = lane_miss[lane];
      end else begin
        miss[lane] = miss_req_t'({random_below(32'hffff_ffff), random_below(32'hffff_ffff)});
      end
    end

    start_ready = chance(knobs.start_ready_per_mille) && !in_stall();

    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (need_below(1000) < knobs.need_change_per_mille) slot_need[slot] = random_need();
    end

    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      walker_free[walker] = walker_state[walker] == WALKER_FREE;
      walker_attach_ok[walker] = walker_attachable(walker);
    end

    done_valid = done_held;
    if (done_held) begin
      done = '{walker: WALKER_W'(done_walker), result: serial_result[walker_serial[done_walker]]};
    end else begin
      done = '0;
      done.walker = WALKER_W'(random_below(NUM_WALKERS));
    end
  endfunction

  // checks of one cycle, sampled before the rising edge
  function automatic void check_reset_outputs();
    if (miss_ready != '0) fail("miss_ready during reset");
    if (start_valid) fail("start_valid during reset");
    if (done_ready) fail("done_ready during reset");
    if (bcast.valid) fail("broadcast during reset");
    if (walker_need != '0) fail("walker need during reset");
    for (int entry = 0; entry < PENDING_DEPTH; entry++) begin
      if (pending_ref[entry].valid) fail("pending reference during reset");
    end
  endfunction

  function automatic void check_refs();
    int model_refs[$];
    int dut_refs  [$];

    foreach (pending_queue[index]) begin
      model_refs.push_back(int'({pending_queue[index].vmid_idx, pending_queue[index].ctx_idx}));
    end
    for (int entry = 0; entry < PENDING_DEPTH; entry++) begin
      if (pending_ref[entry].valid) begin
        dut_refs.push_back(int'({pending_ref[entry].vmid_idx, pending_ref[entry].ctx_idx}));
      end
    end
    model_refs.sort();
    dut_refs.sort();
    if (model_refs != dut_refs) begin
      fail($sformatf(
           "pending references %0d, model queue holds %0d", dut_refs.size(), model_refs.size()));
    end
  endfunction

  function automatic bit same_key(miss_req_t left, miss_req_t right);
    return left.ctx_idx == right.ctx_idx && left.vpn == right.vpn;
  endfunction

  function automatic bit key_in_queue(miss_req_t request);
    foreach (pending_queue[index]) begin
      if (pending_queue[index].ctx_idx == request.ctx_idx
          && pending_queue[index].vpn == request.vpn) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_lanes();
    bit expect_ready[MISS_LANES];
    bit existing[MISS_LANES];
    bit leader[MISS_LANES];
    bit refused[MISS_LANES];
    int peer[MISS_LANES];
    int order[MISS_LANES];
    int ahead;
    int served;
    int free_entries;
    int accepted;
    bit all_same;
    bit full;

    free_entries = PENDING_DEPTH - pending_queue.size();
    full = pending_queue.size() == PENDING_DEPTH;
    for (int place = 0; place < MISS_LANES; place++) begin
      order[place] = (first_lane + place) % MISS_LANES;
    end

    // What each miss joins, from the state at the start of the cycle. A forced miss joins no
    // walker, so it takes the pending entry of its key, the new entry of a lower lane of its key
    // or a new one. A lower unforced lane of its key leads a new entry only when no walker
    // takes it, otherwise the lowest lower forced lane of the key leads.
    for (int lane = 0; lane < MISS_LANES; lane++) begin
      bit forced;
      bit on_walker;

      forced = lane_miss[lane].force_walk;
      on_walker = 1'b0;
      for (int walker = 0; walker < NUM_WALKERS; walker++) begin
        if (walker_open(walker) && walker_holds(walker, lane_miss[lane])) on_walker = 1'b1;
      end
      existing[lane] = key_in_queue(lane_miss[lane]) || (on_walker && !forced);
      peer[lane] = -1;
      for (int lower = lane - 1; lower >= 0; lower--) begin
        if (!lane_busy[lower] || !same_key(lane_miss[lower], lane_miss[lane])) continue;
        if (!forced || lane_miss[lower].force_walk || !on_walker) peer[lane] = lower;
      end
      leader[lane] = lane_busy[lane] && !existing[lane] && peer[lane] < 0;

      // collisions of forced misses
      if (lane_busy[lane] && forced && miss_ready[lane]) begin
        count_forced++;
        if (on_walker) count_forced_beside_walker++;
        if (key_in_queue(lane_miss[lane])) count_forced_on_pending++;
        for (int lower = 0; lower < lane; lower++) begin
          if (!lane_busy[lower] || !same_key(lane_miss[lower], lane_miss[lane])) continue;
          if (lane_miss[lower].force_walk) count_forced_after_forced++;
          else if (on_walker) count_forced_past_walker_lane++;
          else if (!key_in_queue(lane_miss[lane])) count_forced_after_leader++;
          break;
        end
      end
    end

    // the n-th valid lane in the rotating order may take the n-th free entry,
    // followers go with their leader
    ahead = 0;
    for (int place = 0; place < MISS_LANES; place++) begin
      int lane = order[place];

      expect_ready[lane] = leader[lane] && ahead < free_entries;
      refused[lane] = leader[lane] && ahead >= free_entries;
      if (lane_busy[lane]) ahead++;
    end
    for (int lane = 0; lane < MISS_LANES; lane++) begin
      if (!lane_busy[lane]) continue;
      if (existing[lane]) expect_ready[lane] = 1'b1;
      else if (peer[lane] >= 0) expect_ready[lane] = expect_ready[peer[lane]];
      if (since_reset == 0) begin
        expect_ready[lane] = 1'b0;
        count_first_access++;
      end

      if (miss_ready[lane] != expect_ready[lane]) begin
        fail($sformatf(
             "lane %0d ready %0b, expected %0b", lane, miss_ready[lane], expect_ready[lane]));
      end
      if (full && !miss_ready[lane]) count_full_refusal++;
    end

    // the first refused leader goes first next time
    for (int place = 0; place < MISS_LANES; place++) begin
      if (refused[order[place]]) begin
        first_lane = order[place];
        break;
      end
    end

    // new entries, oldest first
    served = 0;
    for (int place = 0; place < MISS_LANES; place++) begin
      int lane = order[place];

      if (!(leader[lane] && miss_ready[lane])) continue;
      pending_queue.push_back('{id: next_entry_id, ctx_idx: lane_miss[lane].ctx_idx,
                              vpn: lane_miss[lane].vpn, vmid_idx: lane_miss[lane].vmid_idx});
      next_entry_id++;
      count_allocs++;
      served++;
    end

    // a waiting miss is passed by each other lane at most once
    for (int lane = 0; lane < MISS_LANES; lane++) begin
      if (lane_busy[lane] && !miss_ready[lane] && leader[lane]) begin
        lane_passed[lane] += served;
        if (lane_passed[lane] > count_most_passed) count_most_passed = lane_passed[lane];
        if (lane_passed[lane] > MISS_LANES - 1) begin
          fail($sformatf("lane %0d passed by %0d newer misses", lane, lane_passed[lane]));
        end
      end
    end

    // attach every accepted slot
    accepted = 0;
    all_same = 1'b1;
    for (int lane = 0; lane < MISS_LANES; lane++) begin
      int slot;
      bit poisoned_holder;

      if (!(lane_busy[lane] && miss_ready[lane])) continue;
      if (!same_key(lane_miss[lane], lane_miss[0])) all_same = 1'b0;
      accepted++;
      count_misses++;
      if (full) count_full_attach++;

      slot = int'({lane_miss[lane].core, lane_miss[lane].slot});
      slot_state[slot] = SLOT_WAIT;
      slot_ctx[slot] = lane_miss[lane].ctx_idx;
      slot_vpn[slot] = lane_miss[lane].vpn;
      slot_since[slot] = cycle;
      slot_tokens[slot].delete();
      slot_forced[slot] = lane_miss[lane].force_walk;
      slot_first_serial[slot] = next_serial;
      poisoned_holder = 1'b0;

      for (int walker = 0; walker < NUM_WALKERS; walker++) begin
        if (!walker_holds(walker, lane_miss[lane])) continue;
        if (walker_open(walker)) begin
          if (!lane_miss[lane].force_walk) slot_tokens[slot].push_back(walker_serial[walker]);
        end else if (done_valid && done_ready && walker == done_walker) begin
          count_done_key++;
        end else if (walker_state[walker] inside {WALKER_BUSY, WALKER_FINISHED}) begin
          poisoned_holder = 1'b1;
        end
      end
      if (slot_tokens[slot].size() > 0) count_walker_attach++;
      if (existing[lane] && key_in_queue(lane_miss[lane])) count_pending_attach++;
      if (leader[lane] && poisoned_holder) count_poison_alloc++;

      foreach (pending_queue[index]) begin
        if (pending_queue[index].ctx_idx == lane_miss[lane].ctx_idx
            && pending_queue[index].vpn == lane_miss[lane].vpn) begin
          slot_tokens[slot].push_back(-pending_queue[index].id - 1);
        end
      end
      if (slot_tokens[slot].size() == 0)
        fail($sformatf("lane %0d accepted with nowhere to go", lane));

      lane_busy[lane]   = 1'b0;
      lane_passed[lane] = 0;
    end
    if (accepted == MISS_LANES && all_same) count_four_merge++;
  endfunction

  // A walker shows in each cycle the masks that its slots offered in the cycle before, over the
  // slots that it held then, so the model state is read here before this cycle's handshakes. A
  // slot that matched several records when it was accepted may sit with any of them, so the
  // mask must contain those of the slots that can only be this walker's and nothing beyond
  // those that can be. check_need_history settles these cases at the broadcast.
  function automatic void check_needs();
    for (int walker = 0; walker < NUM_WALKERS; walker++) begin
      vs_need_t least;
      vs_need_t most;
      logic [NUM_SLOTS-1:0] held;
      bit busy;

      if ((walker_need[walker] & ~need_most[walker]) != '0
          || (need_least[walker] & ~walker_need[walker]) != '0) begin
        fail($sformatf(
             "walker %0d need %03h, expected at least %03h and within %03h",
             walker,
             walker_need[walker],
             need_least[walker],
             need_most[walker]
             ));
      end

      busy = walker_state[walker] inside {WALKER_BUSY, WALKER_FINISHED};

      // a forced slot's class shows from the second cycle of its walk
      if (busy && cycle >= walker_start_cycle[walker] + 2) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (slot_state[slot] != SLOT_WAIT || !slot_forced[slot]) continue;
          if (slot_tokens[slot].size() != 1 || slot_tokens[slot][0] != walker_serial[walker])
            continue;
          count_forced_needs++;
          if ((need_last[slot] & ~walker_need[walker]) != '0) begin
            fail($sformatf(
                 "walker %0d need %03h lacks %03h of forced slot %0d, walk started in cycle %0d",
                 walker,
                 walker_need[walker],
                 need_last[slot],
                 slot,
                 walker_start_cycle[walker]
                 ));
          end
        end
      end

      if (busy) begin
        count_need_checks++;
        if (need_least[walker] != need_most[walker]) count_need_open++;
        need_history[walker].push_back('{cycle: cycle, seen: walker_need[walker],
                                       slot_need: need_last});
      end

      // due next cycle
      least = '0;
      most  = '0;
      held  = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (!busy || slot_state[slot] != SLOT_WAIT) continue;
        if (!has_token(slot, walker_serial[walker])) continue;
        held[slot] = 1'b1;
        most |= slot_need[slot];
        if (slot_tokens[slot].size() == 1) least |= slot_need[slot];
      end

      // the mask moved while the walker kept its slots
      if (busy && least == most && need_least[walker] == need_most[walker]
          && held == need_slots[walker] && least != need_least[walker]) begin
        count_need_changes++;
      end

      need_least[walker] = least;
      need_most[walker]  = most;
      need_slots[walker] = held;
    end
  endfunction

  // A slot named by the broadcast was held from the cycle after its handshake, or after the
  // start if it waited in the pending entry, and the mask follows a cycle later.
  function automatic void check_need_history(int walker, logic [NUM_SLOTS-1:0] slots);
    foreach (need_history[walker][index]) begin
      need_record_t record;
      vs_need_t expected;

      record   = need_history[walker][index];
      expected = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slots[slot] && slot_since[slot] < record.cycle - 1
            && walker_start_cycle[walker] < record.cycle - 1) begin
          expected |= record.slot_need[slot];
        end
      end
      if (record.seen != expected) begin
        fail($sformatf(
             "walker %0d need %03h in cycle %0d, its broadcast slots give %03h",
             walker,
             record.seen,
             record.cycle,
             expected
             ));
        break;
      end
    end
    count_need_walks++;
  endfunction

  function automatic void check_start();
    queue_entry_t head;
    int serial;

    if (start_was_stalled && !(start_valid && start == stalled_start)) begin
      fail("start changed under backpressure");
    end
    start_was_stalled = start_valid && !start_ready;
    stalled_start = start;

    if (!start_valid) begin
      bit any_free;

      any_free = 1'b0;
      for (int walker = 0; walker < NUM_WALKERS; walker++) begin
        any_free |= walker_state[walker] == WALKER_FREE;
      end
      start_wait = pending_queue.size() > 0 && any_free ? start_wait + 1 : 0;
      if (start_wait > START_TIMEOUT) fail("pending miss not started on a free walker");
      return;
    end
    start_wait = 0;

    if (pending_queue.size() == 0) begin
      fail("start with an empty queue");
      return;
    end
    if (walker_state[start.walker] != WALKER_FREE) begin
      fail($sformatf("start on walker %0d, which is not free", start.walker));
    end
    head = pending_queue[0];
    if (start.ctx_idx != head.ctx_idx || start.vpn != head.vpn || start.vmid_idx != head.vmid_idx)
    begin
      fail($sformatf(
           "start key ctx %0d vpn %0h is not the oldest pending key ctx %0d vpn %0h",
           start.ctx_idx,
           start.vpn,
           head.ctx_idx,
           head.vpn
           ));
    end
    if (!start_ready) return;

    // the entry becomes a walk, its slots follow
    void'(pending_queue.pop_front());
    serial = next_serial++;
    count_starts++;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      foreach (slot_tokens[slot][index]) begin
        if (slot_tokens[slot][index] == -head.id - 1) begin
          slot_tokens[slot][index] = serial;
          if (slot_since[slot] == cycle && slot_tokens[slot].size() == 1) count_start_join++;
        end
      end
    end
    need_history[start.walker].delete();
    walker_start_cycle[start.walker] = cycle;

    walker_state[start.walker] = WALKER_BUSY;
    walker_poisoned[start.walker] = 1'b0;
    walker_left[start.walker] = random_range(knobs.latency_min, knobs.latency_max);
    walker_serial[start.walker] = serial;
    walker_ctx[start.walker] = head.ctx_idx;
    walker_vpn[start.walker] = head.vpn;
    walker_vmid[start.walker] = head.vmid_idx;
    serial_result[serial] = '0;
    serial_result[serial].fault_gpa = PA_W'(serial);
    serial_result[serial].gppn = PPN_W'(head.vpn);
    serial_result[serial].data.ppn = PPN_W'({random_below(1 << 30), 14'(serial)});
  endfunction

  function automatic bit has_token(int slot, int token);
    foreach (slot_tokens[slot][index]) begin
      if (slot_tokens[slot][index] == token) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void drop_token(int slot, int token);
    int kept[$];

    foreach (slot_tokens[slot][index]) begin
      if (slot_tokens[slot][index] != token) kept.push_back(slot_tokens[slot][index]);
    end
    slot_tokens[slot] = kept;
  endfunction

  function automatic void check_done();
    logic [NUM_SLOTS-1:0] slots;
    int serial;

    slots = bcast.slots;
    if (!(done_valid && done_ready)) begin
      if (bcast.valid || slots != '0) fail("broadcast without a result");
      return;
    end
    if (!bcast.valid) begin
      fail("result taken without a broadcast");
      return;
    end

    serial = walker_serial[done_walker];
    count_dones++;
    check_need_history(done_walker, slots);
    if (bcast.result != serial_result[serial]) fail("broadcast result differs from the walk");
    if (slots == '0) fail("broadcast with an empty mask");

    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slots[slot]) begin
        if (slot_state[slot] != SLOT_WAIT) begin
          fail($sformatf("slot %0d broadcast but not outstanding", slot));
        end else if (!has_token(slot, serial)) begin
          fail($sformatf("slot %0d broadcast by a walk it was never attached to", slot));
        end
        if (slot_state[slot] == SLOT_WAIT && slot_forced[slot] && serial < slot_first_serial[slot])
        begin
          fail($sformatf(
               "forced slot %0d answered by walker %0d, which was busy when the slot was accepted",
               slot,
               done_walker
               ));
        end
        if (slot_ctx[slot] != walker_ctx[done_walker] || slot_vpn[slot] != walker_vpn[done_walker])
        begin
          fail($sformatf("slot %0d broadcast by a walk of another key", slot));
        end
        slot_state[slot] = SLOT_FREE;
        slot_tokens[slot].delete();
      end else if (slot_state[slot] == SLOT_WAIT) begin
        drop_token(slot, serial);
        if (slot_tokens[slot].size() == 0) begin
          fail($sformatf("slot %0d lost, its walk finished without it", slot));
          slot_state[slot] = SLOT_FREE;
        end
      end
    end

    // the slots of this cycle are now known exactly
    need_least[done_walker] = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slots[slot]) need_least[done_walker] |= slot_need[slot];
    end
    need_most[done_walker] = need_least[done_walker];
    need_slots[done_walker] = slots;

    done_held = 1'b0;
    walker_state[done_walker] = WALKER_RELEASE;
    walker_left[done_walker] = random_range(0, knobs.release_max);
    serial_result.delete(serial);
  endfunction

  function automatic void check_slot_age();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_state[slot] == SLOT_WAIT && cycle - slot_since[slot] > SLOT_TIMEOUT) begin
        fail($sformatf("slot %0d waiting for %0d cycles", slot, cycle - slot_since[slot]));
        slot_state[slot] = SLOT_FREE;
      end
    end
  endfunction

  function automatic bit drained();
    for (int lane = 0; lane < MISS_LANES; lane++) begin
      if (lane_busy[lane]) return 1'b0;
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_state[slot] != SLOT_FREE) return 1'b0;
    end
    return pending_queue.size() == 0;
  endfunction

  // reset, asserted between edges
  function automatic void begin_reset(int length);
    rst_n = 1'b0;
    reset_left = length;
    since_reset = 0;
    clear_model();
  endfunction

  // one clock cycle, called from one place only because verilator inlines
  // every function at each call site
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);

    if (rst_n) advance_walkers();
    generate_lanes();
    drive_inputs();
    #1;

    if (rst_n) begin
      check_refs();
      check_needs();
      check_lanes();
      check_start();
      check_done();
      check_slot_age();
      since_reset++;
    end else begin
      check_reset_outputs();
    end
    need_last = slot_need;

    // reset in mid-traffic, released just after an edge so that the next
    // sampled cycle is the first one out of reset
    if (rst_n && traffic_on && knobs.reset_period > 0 && cycle % knobs.reset_period == 0) begin
      begin_reset(random_range(1, 3));
      count_resets++;
    end else if (!rst_n) begin
      reset_left--;
      if (reset_left == 0) begin
        @(posedge clk);
        #1;
        rst_n = 1'b1;
      end
    end
  endtask

  task automatic require(string name, int count, int minimum);
    $display("  %-22s %0d", name, count);
    if (count < minimum) fail($sformatf("%s: %0d seen, at least %0d needed", name, count, minimum));
  endtask

  initial begin
    int seed;

    tb_unit_pkg::read_test_args("merge_random", test_name, seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    void'(random_below(1));
    need_rng_state = 64'hc2b2_ae3d_27d4_eb4f ^ longint'(seed);
    void'(need_below(1));
    force_rng_state = 64'h1656_67b1_9e37_79f9 ^ longint'(seed);
    void'(force_below(1));
    set_knobs();
    build_keys();

    cycle = 0;
    errors = 0;
    traffic_on = 1'b0;
    miss_valid = '0;
    start_ready = 1'b0;
    done_valid = 1'b0;
    walker_free = '0;
    walker_attach_ok = '0;
    miss = '0;
    done = '0;
    slot_need = '0;
    count_resets = 0;
    rst_n = 1'b1;
    #1;
    begin_reset(4);
    traffic_on = 1'b1;

    // traffic, then drain
    forever begin
      if (traffic_on && cycle >= knobs.traffic_cycles && rst_n) begin
        traffic_on = 1'b0;
        knobs.poison_per_mille = 0;
      end
      if (!traffic_on && (drained() || cycle >= knobs.traffic_cycles + DRAIN_CYCLES)) break;
      step();
    end
    if (!drained()) fail("misses still outstanding after the drain");

    $display("test %s seed %0d, %0d cycles", test_name, seed, cycle);
    require("misses", count_misses, 1000);
    require("walker attaches", count_walker_attach, knobs.min_walker_attach);
    require("pending attaches", count_pending_attach, 1);
    require("allocations", count_allocs, 100);
    require("starts", count_starts, 100);
    require("broadcasts", count_dones, 100);
    require("four lane merges", count_four_merge, knobs.min_four_merge);
    require("refusals when full", count_full_refusal, knobs.min_full_refusal);
    require("accepts when full", count_full_attach, knobs.min_full_attach);
    require("allocs past poison", count_poison_alloc, knobs.min_poison_alloc);
    require("same key at broadcast", count_done_key, knobs.min_done_key);
    require("resets", count_resets, knobs.min_resets);
    require("joins at start", count_start_join, knobs.min_start_join);
    require("need checks", count_need_checks, 1000);
    require("open need checks", count_need_open, 0);
    require("walks replayed", count_need_walks, knobs.min_need_walks);
    require("need changes", count_need_changes, knobs.min_need_changes);
    require("most passed", count_most_passed, knobs.min_most_passed);
    require("access out of reset", count_first_access, knobs.min_first_access);
    require("forced misses", count_forced, knobs.min_forced);
    require("forced beside a walker", count_forced_beside_walker, knobs.min_forced_beside_walker);
    require("forced on pending", count_forced_on_pending, knobs.min_forced_on_pending);
    require("forced after forced", count_forced_after_forced, knobs.min_forced_after_forced);
    require("forced after leader", count_forced_after_leader, knobs.min_forced_after_leader);
    require("forced past walker lane", count_forced_past_walker_lane,
            knobs.min_forced_past_walker_lane);
    require("forced need checks", count_forced_needs, knobs.min_forced_needs);

    tb_unit_pkg::finish_test(errors);
  end

endmodule

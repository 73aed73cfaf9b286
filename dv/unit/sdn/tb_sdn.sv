module tb_sdn;

  import dkt_pkg::*;

  localparam int INSTANCES = 4;
  localparam int MAX_FENCES = 16384;
  localparam int MAX_CYCLES = 400000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int MAX_ERRORS = 10;
  localparam int BROADCAST_BOUND = 64;

  typedef struct {
    int traffic_cycles;
    int instances;
    int fence_per_mille;
    int broadcast_per_mille;
    int gpa_per_mille;
    int va_per_mille;
    int block_per_mille;
    int probe_ready_per_mille;
    int drain_delay_max;
    int probe_delay_max;
    int credit_delay_max;
    int hold_per_mille;
    int hold_min;
    int hold_max;
    int reset_period;
    int one_at_a_time;
    int cores;
    int min_local;
    int min_broadcasts;
    int min_blocked;
    int evict_per_mille;
  } knobs_t;

  logic clk;
  logic rst_n;
  string test_name;
  knobs_t knobs;
  int cycle;
  int errors;
  bit [63:0] rng_state;

  // topology, set before reset
  strap_t [INSTANCES-1:0] strap;
  int parent_of[INSTANCES];
  int port_of[INSTANCES];
  bit in_tree[INSTANCES];

  // design ports
  logic [INSTANCES-1:0] restart_hold;
  logic [INSTANCES-1:0][NUM_CORES-1:0] fence_valid;
  logic [INSTANCES-1:0][NUM_CORES-1:0] fence_ready;
  fence_req_t [INSTANCES-1:0][NUM_CORES-1:0] fence;
  logic [INSTANCES-1:0][NUM_CORES-1:0] fence_done;
  logic [INSTANCES-1:0][NUM_CORES-1:0][REQ_ID_W-1:0] fence_done_id;
  logic [INSTANCES-1:0] cmd_valid;
  fence_cmd_t [INSTANCES-1:0] cmd;
  logic [INSTANCES-1:0] cmd_status_valid;
  logic [INSTANCES-1:0] cmd_blocked;
  logic [INSTANCES-1:0] evict_pending;
  logic [INSTANCES-1:0] va_probe_valid;
  logic [INSTANCES-1:0] gpa_probe_valid;
  logic [INSTANCES-1:0] l2_probe_ready;
  logic [INSTANCES-1:0] l2_probe_done;
  logic [INSTANCES-1:0] gtlb_probe_ready;
  logic [INSTANCES-1:0] gtlb_probe_done;
  logic [INSTANCES-1:0] drain_req;
  logic [INSTANCES-1:0][NUM_CORES-1:0] drain_done;
  logic [INSTANCES-1:0] up_tx_valid;
  sdn_flit_t [INSTANCES-1:0] up_tx_flit;
  logic [INSTANCES-1:0][SDN_CLASSES-1:0] up_tx_credit;
  logic [INSTANCES-1:0] up_rx_valid;
  sdn_flit_t [INSTANCES-1:0] up_rx_flit;
  logic [INSTANCES-1:0][SDN_CLASSES-1:0] up_rx_credit;
  logic [INSTANCES-1:0][NUM_CHILDREN-1:0] down_tx_valid;
  sdn_flit_t [INSTANCES-1:0][NUM_CHILDREN-1:0] down_tx_flit;
  logic [INSTANCES-1:0][NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_tx_credit;
  logic [INSTANCES-1:0][NUM_CHILDREN-1:0] down_rx_valid;
  sdn_flit_t [INSTANCES-1:0][NUM_CHILDREN-1:0] down_rx_flit;
  logic [INSTANCES-1:0][NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_rx_credit;

  for (genvar inst = 0; inst < INSTANCES; inst++) begin : g_dut
    dkt_sdn u_sdn (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .strap_i           (strap[inst]),
      .restart_hold_i    (restart_hold[inst]),
      .fence_valid_i     (fence_valid[inst]),
      .fence_ready_o     (fence_ready[inst]),
      .fence_i           (fence[inst]),
      .fence_done_o      (fence_done[inst]),
      .fence_done_id_o   (fence_done_id[inst]),
      .cmd_valid_o       (cmd_valid[inst]),
      .cmd_o             (cmd[inst]),
      .cmd_status_valid_i(cmd_status_valid[inst]),
      .cmd_blocked_i     (cmd_blocked[inst]),
      .evict_pending_i   (evict_pending[inst]),
      .va_probe_valid_i  (va_probe_valid[inst]),
      .gpa_probe_valid_i (gpa_probe_valid[inst]),
      .l2_probe_ready_i  (l2_probe_ready[inst]),
      .l2_probe_done_i   (l2_probe_done[inst]),
      .gtlb_probe_ready_i(gtlb_probe_ready[inst]),
      .gtlb_probe_done_i (gtlb_probe_done[inst]),
      .drain_req_o       (drain_req[inst]),
      .drain_done_i      (drain_done[inst]),
      .up_tx_valid_o     (up_tx_valid[inst]),
      .up_tx_flit_o      (up_tx_flit[inst]),
      .up_tx_credit_i    (up_tx_credit[inst]),
      .up_rx_valid_i     (up_rx_valid[inst]),
      .up_rx_flit_i      (up_rx_flit[inst]),
      .up_rx_credit_o    (up_rx_credit[inst]),
      .down_tx_valid_o   (down_tx_valid[inst]),
      .down_tx_flit_o    (down_tx_flit[inst]),
      .down_tx_credit_i  (down_tx_credit[inst]),
      .down_rx_valid_i   (down_rx_valid[inst]),
      .down_rx_flit_i    (down_rx_flit[inst]),
      .down_rx_credit_o  (down_rx_credit[inst])
    );
  end

  // relookup hold, a separate instance with its own stimulus
  logic [NUM_CORES-1:0] rl_valid;
  logic [NUM_CORES-1:0] rl_ready;
  l2_req_t [NUM_CORES-1:0] rl_req;
  ctx_ref_t [NUM_SLOTS-1:0] rl_slot_ref;
  walk_bcast_t rl_bcast;
  logic rl_walk_hold;
  logic rl_hold;

  initial begin
    rl_valid = '0;
    rl_ready = '0;
    rl_req = '0;
    rl_slot_ref = '0;
    rl_bcast = '0;
    rl_walk_hold = 1'b0;
  end

  dkt_sdn_relookup u_relookup (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .l2_req_valid_i(rl_valid),
    .l2_req_ready_i(rl_ready),
    .l2_req_i      (rl_req),
    .slot_ref_i    (rl_slot_ref),
    .walk_bcast_i  (rl_bcast),
    .walk_hold_i   (rl_walk_hold),
    .restart_hold_o(rl_hold)
  );

  // flits cross the links unchanged, credits go through the delay queues below
  always_comb begin
    up_rx_valid = '0;
    up_rx_flit = '0;
    down_rx_valid = '0;
    down_rx_flit = '0;
    for (int inst = 1; inst < INSTANCES; inst++) begin
      if (in_tree[inst]) begin
        up_rx_valid[inst] = down_tx_valid[parent_of[inst]][port_of[inst]];
        up_rx_flit[inst] = down_tx_flit[parent_of[inst]][port_of[inst]];
        down_rx_valid[parent_of[inst]][port_of[inst]] = up_tx_valid[inst];
        down_rx_flit[parent_of[inst]][port_of[inst]] = up_tx_flit[inst];
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // random numbers
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int random_below(int limit);
    if (limit <= 1) return 0;
    return int'(next_random() % limit);
  endfunction

  function automatic bit chance(int per_mille);
    return random_below(1000) < per_mille;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endtask

  // reference decode, from the fence table of the interface specification
  function automatic fence_cmd_t expected_cmd(fence_req_t request);
    fence_cmd_t result;
    result = '0;
    if (request.op == OP_HFENCE_GVMA) begin
      result.kind = request.rs1_x0 ? FENCE_VS_G_EPOCH : FENCE_GPA_PROBE;
      result.virt = 1'b1;
      result.all_vmid = request.rs2_x0;
      result.vmid = request.rs2[VMID_W-1:0];
      result.all_asid = 1'b1;
      result.page = request.rs1[47:10];
    end else begin
      result.virt = request.op == OP_HFENCE_VVMA || request.virt;
      result.vmid = result.virt ? request.vmid : '0;
      result.all_asid = request.rs2_x0;
      result.asid = request.rs2;
      result.page = request.rs1[49:12];
      if (!request.rs1_x0) result.kind = FENCE_VA_PROBE;
      else if (request.rs2_x0) result.kind = FENCE_VS_EPOCH;
      else result.kind = FENCE_CTX_EPOCH;
    end
    return result;
  endfunction

  // fence records, the serial number travels in the page bits
  int serial_next;
  bit rec_live[MAX_FENCES];
  int rec_origin[MAX_FENCES];
  int rec_core[MAX_FENCES];
  bit rec_bcast[MAX_FENCES];
  fence_req_t rec_req[MAX_FENCES];
  int rec_handshake[MAX_FENCES];
  int rec_applies[MAX_FENCES][INSTANCES];
  int rec_complete[MAX_FENCES][INSTANCES];
  int rec_drains_left[MAX_FENCES][INSTANCES];
  int rec_probes_left[MAX_FENCES][INSTANCES];
  int rec_tag[MAX_FENCES];

  // cores
  int outstanding[INSTANCES][NUM_CORES][NUM_REQ_IDS];
  bit offering[INSTANCES][NUM_CORES];
  int offer_serial[INSTANCES][NUM_CORES];
  int handshake_serial[INSTANCES];
  int last_handshake[INSTANCES];

  // context table stand-in, probes and slices
  bit last_cmd_valid[INSTANCES];
  fence_cmd_t last_cmd[INSTANCES];
  int parked[INSTANCES][$];
  int tree_expected[INSTANCES][$];
  int l2_queue[INSTANCES][$];
  int l2_due[INSTANCES][$];
  int g_queue[INSTANCES][$];
  int g_due[INSTANCES][$];
  int slice_queue[INSTANCES][NUM_CORES][$];
  int slice_due[INSTANCES][NUM_CORES][$];
  bit status_now[INSTANCES];
  int status_serial[INSTANCES];

  // links, indexed by the child instance, 0 up and 1 down
  int credit_due[INSTANCES][2][SDN_CLASSES][$];
  int credit_outstanding[INSTANCES][2][SDN_CLASSES];
  int root_order[$];
  int link_applies[INSTANCES];
  int link_dones[INSTANCES];
  int link_acks[INSTANCES];
  int link_requests[INSTANCES];

  // hold
  int hold_since[INSTANCES];

  // eviction requests of the context tables
  bit pending_before[INSTANCES];

  // counters
  int count_local;
  int count_broadcast;
  int count_blocked;
  int count_resets;
  int count_hold_refusals;
  int worst_broadcast;
  int count_done;
  int count_withheld;
  int count_after_withheld;

  function automatic bit instance_live(int inst);
    return inst < knobs.instances;
  endfunction

  task automatic set_topology();
    strap = '0;
    for (int inst = 0; inst < INSTANCES; inst++) begin
      in_tree[inst] = instance_live(inst);
      strap[inst].instance_id = INST_W'(inst);
    end
    strap[0].root = 1'b1;

    // root with children 1 and 2, instance 3 below instance 1
    parent_of[1] = 0;
    port_of[1] = 0;
    parent_of[2] = 0;
    port_of[2] = 1;
    parent_of[3] = 1;
    port_of[3] = 0;
    parent_of[0] = 0;
    port_of[0] = 0;
    for (int inst = 1; inst < INSTANCES; inst++) begin
      if (in_tree[inst]) strap[parent_of[inst]].child_present[port_of[inst]] = 1'b1;
    end
  endtask

  function automatic int hops_to_root(int inst);
    int hops = 0;
    while (inst != 0) begin
      inst = parent_of[inst];
      hops++;
    end
    return hops;
  endfunction

  // four hops of 4 cycles, each waiting at most for one delayed credit
  function automatic int hold_bound();
    return 4 * (4 + 1 + knobs.credit_delay_max);
  endfunction

  task automatic clear_reference();
    for (int serial = 0; serial < MAX_FENCES; serial++) rec_live[serial] = 1'b0;
    for (int inst = 0; inst < INSTANCES; inst++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        offering[inst][core] = 1'b0;
        for (int id = 0; id < NUM_REQ_IDS; id++) outstanding[inst][core][id] = -1;
        slice_queue[inst][core].delete();
        slice_due[inst][core].delete();
      end
      last_cmd_valid[inst] = 1'b0;
      parked[inst].delete();
      tree_expected[inst].delete();
      l2_queue[inst].delete();
      l2_due[inst].delete();
      g_queue[inst].delete();
      g_due[inst].delete();
      for (int direction = 0; direction < 2; direction++) begin
        for (int cls = 0; cls < SDN_CLASSES; cls++) begin
          credit_due[inst][direction][cls].delete();
          credit_outstanding[inst][direction][cls] = 0;
        end
      end
      link_applies[inst] = 0;
      link_dones[inst] = 0;
      link_acks[inst] = 0;
      link_requests[inst] = 0;
      hold_since[inst] = -1;
      pending_before[inst] = 1'b0;
    end
    root_order.delete();
  endtask

  task automatic clear_inputs();
    fence_valid = '0;
    fence = '0;
    cmd_status_valid = '0;
    cmd_blocked = '0;
    evict_pending = '0;
    va_probe_valid = '0;
    gpa_probe_valid = '0;
    l2_probe_ready = '0;
    l2_probe_done = '0;
    gtlb_probe_ready = '0;
    gtlb_probe_done = '0;
    drain_done = '0;
    up_tx_credit = '0;
    down_tx_credit = '0;
    restart_hold = '0;
  endtask

  // a new fence for one core
  function automatic fence_req_t make_fence(int serial, int id, bit broadcast);
    fence_req_t request;
    int pick;
    request = '0;
    pick = random_below(1000);
    request.id = REQ_ID_W'(id);
    request.broadcast = broadcast;
    request.vmid = VMID_W'(random_below(4));
    request.rs2 = ASID_W'(random_below(4));
    request.rs2_x0 = chance(400);
    request.virt = chance(500);
    if (pick < knobs.gpa_per_mille) begin
      request.op = OP_HFENCE_GVMA;
      request.rs1_x0 = 1'b0;
    end else if (pick < knobs.gpa_per_mille + knobs.va_per_mille) begin
      request.op = chance(500) ? OP_HFENCE_VVMA : OP_SFENCE_VMA;
      request.rs1_x0 = 1'b0;
    end else begin
      request.op = req_op_e'(1 + random_below(3));
      request.rs1_x0 = 1'b1;
    end
    // the serial sits in the page bits, also for x0 forms, so that every command names its fence
    if (request.op == OP_HFENCE_GVMA) request.rs1 = XLEN'(serial) << 10;
    else request.rs1 = XLEN'(serial) << 12;
    if (request.op != OP_HFENCE_GVMA && !request.rs1_x0 && chance(300)) begin
      request.rs1[63:48] = '1;
    end
    return request;
  endfunction

  function automatic int serial_of_cmd(fence_cmd_t command);
    return int'(command.page);
  endfunction

  function automatic bit fences_outstanding();
    for (int inst = 0; inst < INSTANCES; inst++)
    for (int core = 0; core < NUM_CORES; core++) begin
      if (offering[inst][core]) return 1'b1;
      for (int id = 0; id < NUM_REQ_IDS; id++) if (outstanding[inst][core][id] >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_hold();
    for (int inst = 0; inst < INSTANCES; inst++) if (restart_hold[inst]) return 1'b1;
    return 1'b0;
  endfunction

  // drive inputs for this cycle
  bit traffic_on;

  task automatic drive();
    // cores keep an offer until it is taken
    for (int inst = 0; inst < knobs.instances; inst++) begin
      for (int core = 0; core < knobs.cores; core++) begin
        if (!offering[inst][core] && traffic_on && chance(
                knobs.fence_per_mille
            ) && serial_next < MAX_FENCES - 1 &&
                (knobs.one_at_a_time == 0 || !fences_outstanding())) begin
          int id = -1;
          int start = random_below(NUM_REQ_IDS);
          for (int step = 0; step < NUM_REQ_IDS; step++) begin
            int candidate = (start + step) % NUM_REQ_IDS;
            if (id < 0 && outstanding[inst][core][candidate] < 0) id = candidate;
          end
          if (id >= 0) begin
            int serial = serial_next;
            serial_next++;
            rec_live[serial] = 1'b1;
            rec_origin[serial] = inst;
            rec_core[serial] = core;
            rec_bcast[serial] = knobs.instances > 1 && chance(knobs.broadcast_per_mille);
            rec_req[serial] = make_fence(serial, id, rec_bcast[serial]);
            rec_handshake[serial] = -1;
            rec_tag[serial] = -1;
            for (int other = 0; other < INSTANCES; other++) begin
              rec_applies[serial][other] = 0;
              rec_complete[serial][other] = -1;
              rec_drains_left[serial][other] = 0;
              rec_probes_left[serial][other] = 0;
            end
            outstanding[inst][core][id] = serial;
            offering[inst][core] = 1'b1;
            offer_serial[inst][core] = serial;
          end
        end
        fence_valid[inst][core] = offering[inst][core];
        fence[inst][core] = offering[inst][core] ? rec_req[offer_serial[inst][core]] : '0;
      end
    end

    for (int inst = 0; inst < knobs.instances; inst++) begin
      // context table answers the command of the previous cycle
      evict_pending[inst] = chance(knobs.evict_per_mille);
      status_now[inst] = last_cmd_valid[inst];
      cmd_status_valid[inst] = last_cmd_valid[inst];
      cmd_blocked[inst] = 1'b0;
      va_probe_valid[inst] = 1'b0;
      gpa_probe_valid[inst] = 1'b0;
      if (last_cmd_valid[inst]) begin
        status_serial[inst] = serial_of_cmd(last_cmd[inst]);
        cmd_blocked[inst] = chance(knobs.block_per_mille);
        va_probe_valid[inst] = !cmd_blocked[inst] && last_cmd[inst].kind == FENCE_VA_PROBE;
        gpa_probe_valid[inst] = !cmd_blocked[inst] && last_cmd[inst].kind == FENCE_GPA_PROBE;
      end

      // probes answer in order
      l2_probe_ready[inst] = chance(knobs.probe_ready_per_mille);
      gtlb_probe_ready[inst] = chance(knobs.probe_ready_per_mille);
      l2_probe_done[inst] = l2_queue[inst].size() != 0 && l2_due[inst][0] <= cycle;
      gtlb_probe_done[inst] = g_queue[inst].size() != 0 && g_due[inst][0] <= cycle;

      // slices answer drains in order
      for (int core = 0; core < NUM_CORES; core++) begin
        drain_done[inst][core] = slice_queue[inst][core].size() != 0
            && slice_due[inst][core][0] <= cycle;
      end
    end

    // credit returns
    up_tx_credit   = '0;
    down_tx_credit = '0;
    for (int inst = 1; inst < knobs.instances; inst++) begin
      for (int cls = 0; cls < SDN_CLASSES; cls++) begin
        if (credit_due[inst][0][cls].size() != 0 && credit_due[inst][0][cls][0] <= cycle) begin
          up_tx_credit[inst][cls] = 1'b1;
        end
        if (credit_due[inst][1][cls].size() != 0 && credit_due[inst][1][cls][0] <= cycle) begin
          down_tx_credit[parent_of[inst]][port_of[inst]][cls] = 1'b1;
        end
      end
    end
  endtask

  // completion of one instance's apply
  task automatic note_progress(int serial, int inst);
    if (rec_drains_left[serial][inst] == 0 && rec_probes_left[serial][inst] == 0
        && rec_complete[serial][inst] < 0) begin
      rec_complete[serial][inst] = cycle;
    end
  endtask

  task automatic apply_fence(int inst, int serial, bit va, bit gpa);
    if (rec_applies[serial][inst] != 0) begin
      fail($sformatf("fence %0d applied twice in instance %0d", serial, inst));
    end
    rec_applies[serial][inst] = rec_applies[serial][inst] + 1;
    rec_drains_left[serial][inst] = NUM_CORES;
    rec_probes_left[serial][inst] = int'(va) + int'(gpa);
    for (int core = 0; core < NUM_CORES; core++) begin
      slice_queue[inst][core].push_back(serial);
      slice_due[inst][core].push_back(cycle + 1 + random_below(knobs.drain_delay_max + 1));
    end
    if (va) begin
      l2_queue[inst].push_back(serial);
      l2_due[inst].push_back(cycle + 1 + random_below(knobs.probe_delay_max + 1));
    end
    if (gpa) begin
      g_queue[inst].push_back(serial);
      g_due[inst].push_back(cycle + 1 + random_below(knobs.probe_delay_max + 1));
    end
  endtask

  function automatic int next_credit_due(int child, int direction, int cls);
    int due = cycle + 1 + random_below(knobs.credit_delay_max + 1);
    int size = credit_due[child][direction][cls].size();
    if (size != 0 && credit_due[child][direction][cls][size-1] >= due) begin
      due = credit_due[child][direction][cls][size-1] + 1;
    end
    return due;
  endfunction

  task automatic check_flit(int child, int direction, sdn_flit_t flit);
    int serial;
    int cls = is_request_class(flit.msg) ? SDN_CLASS_REQUEST : SDN_CLASS_RESPONSE;
    credit_outstanding[child][direction][cls]++;
    if (credit_outstanding[child][direction][cls] > SDN_CREDITS) begin
      fail($sformatf(
           "link of instance %0d dir %0d class %0d over its credits", child, direction, cls));
    end
    if (flit.reserved != '0) fail("reserved flit bits set");
    serial = int'(flit.page);
    case (flit.msg)
      SDN_MSG_REQUEST: begin
        if (direction != 0) fail("request sent down");
        link_requests[child]++;
        if (serial >= MAX_FENCES || !rec_live[serial] || !rec_bcast[serial]) begin
          fail($sformatf("request for unknown fence %0d", serial));
        end else begin
          if (int'(flit.origin) != rec_origin[serial]) fail("request origin differs");
          if (flit.op != rec_req[serial].op || flit.vmid != rec_req[serial].vmid
              || flit.rs2 != rec_req[serial].rs2 || flit.rs1_x0 != rec_req[serial].rs1_x0
              || flit.rs2_x0 != rec_req[serial].rs2_x0 || flit.virt != rec_req[serial].virt) begin
            fail($sformatf("request fields of fence %0d differ", serial));
          end
          if (rec_tag[serial] >= 0 && rec_tag[serial] != int'(flit.tag)) fail("tag changed");
          rec_tag[serial] = int'(flit.tag);
        end
      end
      SDN_MSG_APPLY: begin
        if (direction != 1) fail("apply sent up");
        if (link_applies[child] >= root_order.size()) begin
          fail($sformatf("apply to instance %0d ahead of the root order", child));
        end else if (root_order[link_applies[child]] != serial) begin
          fail($sformatf(
               "apply %0d to instance %0d, root order has %0d",
               serial,
               child,
               root_order[link_applies[child]]
               ));
        end
        link_applies[child]++;
      end
      SDN_MSG_ACK: begin
        if (direction != 0) fail("ack sent down");
        link_acks[child]++;
        if (link_acks[child] > link_applies[child]) fail("ack without an apply");
      end
      SDN_MSG_DONE: begin
        if (direction != 1) fail("done sent up");
        link_dones[child]++;
        if (link_dones[child] > link_acks[child]) fail("done before the ack on that link");
      end
      SDN_MSG_HOLD: ;
      default: fail("unknown message");
    endcase
  endtask

  // the root's order, seen on the first link below it
  task automatic note_root_order(sdn_flit_t flit);
    int serial = int'(flit.page);
    root_order.push_back(serial);
    if (serial >= MAX_FENCES || !rec_live[serial] || !rec_bcast[serial]) begin
      fail($sformatf("root ordered unknown fence %0d", serial));
      return;
    end
    for (int inst = 0; inst < knobs.instances; inst++) begin
      if (inst != rec_origin[serial]) tree_expected[inst].push_back(serial);
    end
  endtask

  task automatic check_done(int serial);
    int origin = rec_origin[serial];
    count_done++;
    if (rec_handshake[serial] < 0) fail($sformatf("fence %0d done before its handshake", serial));
    if (!rec_bcast[serial]) begin
      if (rec_complete[serial][origin] < 0 || rec_complete[serial][origin] >= cycle) begin
        fail($sformatf("local fence %0d done before its drains and probes", serial));
      end
    end else begin
      int latency = int'(cycle - rec_handshake[serial]);
      for (int inst = 0; inst < knobs.instances; inst++) begin
        if (rec_applies[serial][inst] != 1) begin
          fail($sformatf(
               "broadcast %0d done with %0d applies in %0d", serial, rec_applies[serial][inst], inst
               ));
        end
        if (rec_complete[serial][inst] < 0 || rec_complete[serial][inst] >= cycle) begin
          fail($sformatf("broadcast %0d done before instance %0d drained it", serial, inst));
        end
      end
      if (latency > worst_broadcast) worst_broadcast = latency;
      if (knobs.one_at_a_time != 0 && latency > BROADCAST_BOUND) begin
        fail($sformatf("broadcast %0d from %0d took %0d cycles", serial, origin, latency));
      end
    end
    rec_live[serial] = 1'b0;
  endtask

  // sample outputs and update the reference for this cycle
  task automatic observe();
    // core handshakes and the hold
    for (int inst = 0; inst < knobs.instances; inst++) begin
      handshake_serial[inst] = -1;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (fence_ready[inst][core] && !fence_valid[inst][core]) fail("ready without a fence");
        if (fence_valid[inst][core] && fence_ready[inst][core]) begin
          int serial = offer_serial[inst][core];
          if (handshake_serial[inst] >= 0) fail("two fences granted in one cycle");
          handshake_serial[inst] = serial;
          rec_handshake[serial]  = cycle;
          offering[inst][core]   = 1'b0;
          if (rec_bcast[serial]) count_broadcast++;
          else count_local++;
          if (restart_hold[inst]) fail("fence granted while the own restart hold is high");
          for (int other = 0; other < knobs.instances; other++) begin
            if (hold_since[other] >= 0 && cycle >= hold_since[other] + hold_bound()) begin
              fail(
                  $sformatf(
                  "fence granted in %0d, hold of %0d high since %0d", inst, other, hold_since[other]
                  ));
            end
          end
        end else if (fence_valid[inst][core] && any_hold()) begin
          count_hold_refusals++;
        end
      end
    end

    // An eviction request withholds the grant of its cycle, so no command
    // follows it, and only that cycle is lost.
    for (int inst = 0; inst < knobs.instances; inst++) begin
      if (evict_pending[inst] && handshake_serial[inst] >= 0) begin
        fail($sformatf("fence granted in %0d beside an eviction request", inst));
      end
      if (pending_before[inst] && cmd_valid[inst]) begin
        fail($sformatf("command in %0d in the cycle after an eviction request", inst));
      end
      if (evict_pending[inst] && fence_valid[inst] != '0) count_withheld++;
      if (pending_before[inst] && !evict_pending[inst] && handshake_serial[inst] >= 0) begin
        count_after_withheld++;
      end
      pending_before[inst] = evict_pending[inst];
    end

    for (int inst = 0; inst < knobs.instances; inst++) begin
      // status cycle: the apply edge, drain raised with it
      if (status_now[inst]) begin
        int serial = status_serial[inst];
        if (cmd_blocked[inst]) begin
          count_blocked++;
          parked[inst].push_back(serial);
          if (drain_req[inst]) fail("drain raised for a blocked fence");
        end else begin
          if (!drain_req[inst]) fail("no drain in the apply cycle");
          if (serial < MAX_FENCES && rec_live[serial]) begin
            apply_fence(inst, serial, va_probe_valid[inst], gpa_probe_valid[inst]);
          end
        end
      end else if (drain_req[inst]) begin
        fail("drain without an applied fence");
      end

      // command of this cycle: a core handshake of the last cycle, a retry or a tree apply
      if (cmd_valid[inst]) begin
        int serial = serial_of_cmd(cmd[inst]);
        int expected;
        if (serial >= MAX_FENCES || !rec_live[serial]) begin
          fail($sformatf("command for unknown fence %0d in %0d", serial, inst));
        end else begin
          if (cmd[inst] != expected_cmd(rec_req[serial])) begin
            fail($sformatf("command of fence %0d decoded wrong in %0d", serial, inst));
          end
          if (last_handshake[inst] >= 0) begin
            if (serial != last_handshake[inst]) begin
              fail($sformatf(
                   "fence %0d handshaken in %0d, command names %0d",
                   last_handshake[inst],
                   inst,
                   serial
                   ));
            end
          end else begin
            int position = -1;
            foreach (parked[inst][index])
            if (position < 0 && parked[inst][index] == serial) position = index;
            if (position >= 0) begin
              parked[inst].delete(position);
            end else if (tree_expected[inst].size() == 0) begin
              fail($sformatf("tree apply %0d in %0d without a root order", serial, inst));
            end else begin
              expected = tree_expected[inst].pop_front();
              if (expected != serial) begin
                fail($sformatf("tree apply %0d in %0d, root order has %0d", serial, inst, expected
                     ));
              end
            end
          end
        end
      end else if (last_handshake[inst] >= 0) begin
        fail($sformatf(
             "fence %0d handshaken in %0d without a command next cycle", last_handshake[inst], inst
             ));
      end
      last_cmd_valid[inst] = cmd_valid[inst];
      last_cmd[inst] = cmd[inst];
      last_handshake[inst] = handshake_serial[inst];

      // slices and probes
      for (int core = 0; core < NUM_CORES; core++) begin
        if (drain_done[inst][core]) begin
          int serial = slice_queue[inst][core].pop_front();
          void'(slice_due[inst][core].pop_front());
          rec_drains_left[serial][inst]--;
          note_progress(serial, inst);
        end
      end
      if (l2_probe_done[inst]) begin
        int serial = l2_queue[inst].pop_front();
        void'(l2_due[inst].pop_front());
        rec_probes_left[serial][inst]--;
        note_progress(serial, inst);
      end
      if (gtlb_probe_done[inst]) begin
        int serial = g_queue[inst].pop_front();
        void'(g_due[inst].pop_front());
        rec_probes_left[serial][inst]--;
        note_progress(serial, inst);
      end

      // fence responses
      for (int core = 0; core < NUM_CORES; core++) begin
        if (fence_done[inst][core]) begin
          int serial = outstanding[inst][core][fence_done_id[inst][core]];
          if (serial < 0 || offering[inst][core] && offer_serial[inst][core] == serial) begin
            fail($sformatf(
                 "done for id %0d of core %0d in %0d, nothing outstanding",
                 fence_done_id[inst][core],
                 core,
                 inst
                 ));
          end else begin
            check_done(serial);
            outstanding[inst][core][fence_done_id[inst][core]] = -1;
          end
        end
      end
    end

    // links: the root's first link defines the order
    for (int inst = 1; inst < knobs.instances; inst++) begin
      if (parent_of[inst] == 0 && port_of[inst] == 0 && down_tx_valid[0][0]
          && down_tx_flit[0][0].msg == SDN_MSG_APPLY) begin
        note_root_order(down_tx_flit[0][0]);
      end
    end
    for (int inst = 1; inst < knobs.instances; inst++) begin
      if (up_tx_valid[inst]) check_flit(inst, 0, up_tx_flit[inst]);
      if (down_tx_valid[parent_of[inst]][port_of[inst]]) begin
        check_flit(inst, 1, down_tx_flit[parent_of[inst]][port_of[inst]]);
      end

      // credit pulses of the receivers enter the delay queues
      for (int cls = 0; cls < SDN_CLASSES; cls++) begin
        if (down_rx_credit[parent_of[inst]][port_of[inst]][cls]) begin
          credit_due[inst][0][cls].push_back(next_credit_due(inst, 0, cls));
        end
        if (up_rx_credit[inst][cls]) begin
          credit_due[inst][1][cls].push_back(next_credit_due(inst, 1, cls));
        end
        if (up_tx_credit[inst][cls]) begin
          void'(credit_due[inst][0][cls].pop_front());
          credit_outstanding[inst][0][cls]--;
        end
        if (down_tx_credit[parent_of[inst]][port_of[inst]][cls]) begin
          void'(credit_due[inst][1][cls].pop_front());
          credit_outstanding[inst][1][cls]--;
        end
      end
    end
    for (int inst = knobs.instances; inst < INSTANCES; inst++) begin
      if (up_tx_valid[inst] || down_tx_valid[inst] != '0) fail("instance outside the tree talks");
    end
    if (up_tx_valid[0] || up_rx_credit[0] != '0) fail("root up-port not idle");
    for (int inst = 0; inst < knobs.instances; inst++) begin
      for (int port = 0; port < NUM_CHILDREN; port++) begin
        if (!strap[inst].child_present[port]
            && (down_tx_valid[inst][port] || down_rx_credit[inst][port] != '0)) begin
          fail("absent child port not idle");
        end
      end
    end
  endtask

  // restart hold stimulus
  task automatic drive_hold();
    for (int inst = 0; inst < knobs.instances; inst++) begin
      if (restart_hold[inst]) begin
        if (cycle >= hold_since[inst] + knobs.hold_min
            && (cycle >= hold_since[inst] + knobs.hold_max || chance(
                20
            ))) begin
          // fences accepted before the hold must have finished meanwhile
          if (knobs.hold_min >= 400) begin
            for (int other = 0; other < knobs.instances; other++)
            for (int core = 0; core < NUM_CORES; core++)
            for (int id = 0; id < NUM_REQ_IDS; id++) begin
              int serial = outstanding[other][core][id];
              if (serial >= 0 && rec_handshake[serial] >= 0
                  && rec_handshake[serial] < hold_since[inst]) begin
                fail($sformatf("fence %0d accepted before the hold still open", serial));
              end
            end
          end
          restart_hold[inst] = 1'b0;
          hold_since[inst]   = -1;
        end
      end else if (traffic_on && chance(knobs.hold_per_mille)) begin
        restart_hold[inst] = 1'b1;
        hold_since[inst]   = cycle;
      end
    end
  endtask

  // reset of the whole tree, checked while it lasts
  task automatic tree_reset(int length);
    rst_n = 1'b0;
    clear_inputs();
    clear_reference();
    for (int step = 0; step < length; step++) begin
      @(posedge clk);
      #2;
      cycle++;
      #2;
      if (fence_ready != '0 || fence_done != '0 || cmd_valid != '0 || drain_req != '0
          || up_tx_valid != '0 || down_tx_valid != '0 || up_rx_credit != '0
          || down_rx_credit != '0) begin
        fail("output active in reset");
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    count_resets++;
  endtask

  task automatic set_knobs();
    knobs = '{
        traffic_cycles: 6000,
        instances: 4,
        fence_per_mille: 20,
        broadcast_per_mille: 500,
        gpa_per_mille: 150,
        va_per_mille: 300,
        block_per_mille: 20,
        probe_ready_per_mille: 900,
        drain_delay_max: 8,
        probe_delay_max: 12,
        credit_delay_max: 3,
        hold_per_mille: 0,
        hold_min: 20,
        hold_max: 200,
        reset_period: 0,
        one_at_a_time: 0,
        cores: NUM_CORES,
        min_local: 50,
        min_broadcasts: 100,
        min_blocked: 1,
        evict_per_mille: 0
    };
    case (test_name)
      "decode_kinds": begin
        knobs.instances = 1;
        knobs.broadcast_per_mille = 0;
        knobs.block_per_mille = 0;
        knobs.min_broadcasts = 0;
        knobs.min_blocked = 0;
        knobs.traffic_cycles = 3000;
      end
      "local_random": begin
        knobs.broadcast_per_mille = 0;
        knobs.min_broadcasts = 0;
        knobs.fence_per_mille = 60;
      end
      "park_retry": begin
        knobs.instances = 2;
        knobs.block_per_mille = 250;
        knobs.min_blocked = 100;
      end
      "gpa_probe": begin
        knobs.gpa_per_mille = 700;
        knobs.va_per_mille = 200;
        knobs.probe_delay_max = 40;
        knobs.probe_ready_per_mille = 600;
        knobs.block_per_mille = 0;
        knobs.min_blocked = 0;
      end
      "bcast_two": begin
        knobs.instances = 2;
        knobs.broadcast_per_mille = 800;
      end
      "bcast_three": begin
        knobs.instances = 3;
        knobs.broadcast_per_mille = 800;
      end
      "bcast_random": ;
      "bcast_stress": begin
        knobs.fence_per_mille = 150;
        knobs.broadcast_per_mille = 900;
        knobs.drain_delay_max = 3;
        knobs.probe_delay_max = 4;
        knobs.min_broadcasts = 1000;
      end
      "credit_slow": begin
        knobs.credit_delay_max = 30;
        knobs.broadcast_per_mille = 900;
        knobs.fence_per_mille = 60;
      end
      "bcast_latency": begin
        knobs.one_at_a_time = 1;
        knobs.fence_per_mille = 200;
        knobs.broadcast_per_mille = 1000;
        knobs.gpa_per_mille = 0;
        knobs.va_per_mille = 0;
        knobs.block_per_mille = 0;
        knobs.drain_delay_max = 3;
        knobs.credit_delay_max = 0;
        knobs.min_local = 0;
        knobs.min_broadcasts = 50;
        knobs.min_blocked = 0;
      end
      "hold": begin
        knobs.hold_per_mille  = 3;
        knobs.fence_per_mille = 60;
      end
      "hold_long": begin
        knobs.hold_per_mille = 2;
        knobs.hold_min = 400;
        knobs.hold_max = 600;
        knobs.fence_per_mille = 80;
        knobs.traffic_cycles = 8000;
      end
      "evict_withhold": begin
        knobs.evict_per_mille = 300;
        knobs.fence_per_mille = 80;
        knobs.block_per_mille = 100;
        knobs.min_blocked = 20;
      end
      "relookup": knobs.instances = 1;
      "reset_mid": begin
        knobs.reset_period = 700;
        knobs.fence_per_mille = 80;
        knobs.broadcast_per_mille = 800;
        knobs.min_broadcasts = 50;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask


  // Slot 0 of core 0 looks up every other cycle: a first lookup, then for each relookup two
  // forced walks and the relookup, which alternates between a forced walk and a plain lookup.
  // The hold must stay low until the relookup that brings the count to RESTART_LIMIT, rise in
  // the next cycle, and fall in the cycle after the slot is freed.
  task automatic relookup_first_rise();
    l2_req_t lookups[$];
    l2_req_t lookup;
    int steps;
    int relookups;
    bit freed;
    bit expected;

    lookups.push_back('0);
    for (int count = 0; count < RESTART_LIMIT; count++) begin
      lookup = '0;
      lookup.force_walk = 1'b1;
      lookups.push_back(lookup);
      lookups.push_back(lookup);
      lookup.relookup   = 1'b1;
      lookup.force_walk = count % 2 == 0;
      lookups.push_back(lookup);
    end

    steps = 2 * lookups.size() + 6;
    relookups = 0;
    freed = 1'b0;
    rl_slot_ref[0].valid = 1'b1;
    for (int step = 0; step < steps; step++) begin
      @(negedge clk);
      cycle++;
      expected = relookups >= RESTART_LIMIT && !freed;
      if (rl_hold !== expected) begin
        fail($sformatf(
             "relookup hold %0b after %0d relookups of one slot (freed %0b), expected %0b",
             rl_hold,
             relookups,
             freed,
             expected
             ));
      end

      rl_valid = '0;
      rl_ready = '1;
      rl_req   = '0;
      if (relookups >= RESTART_LIMIT && rl_hold === 1'b1) begin
        rl_slot_ref[0].valid = 1'b0;
        freed = 1'b1;
      end else if (step % 2 == 1 && lookups.size() != 0) begin
        rl_valid[0] = 1'b1;
        rl_req[0]   = lookups.pop_front();
        if (rl_req[0].relookup) relookups++;
      end
    end
    if (!freed) fail("relookup hold never raised by one slot");
    rl_valid = '0;
    rl_ready = '0;
    rl_req = '0;
    rl_slot_ref = '0;
  endtask

  // Each miss slot is allocated and freed at random and sends lookups with force_walk and
  // relookup set at random, and walk results reach random slots. A slot is allocated either as
  // one that mostly forces walks or as one that mostly looks up again. Only its lookups with
  // relookup set count. The hold must follow the walkers' hold and, from the cycle after, every
  // slot that is still busy with RESTART_LIMIT relookups or more, or that a walk result reached
  // while the walkers' hold was high.
  task automatic test_relookup();
    int relooks[NUM_SLOTS];
    int plain_forces[NUM_SLOTS];
    bit forced[NUM_SLOTS];
    bit forcing[NUM_SLOTS];
    bit quiet[NUM_SLOTS];
    bit held[NUM_SLOTS];
    int kinds[4];
    bit expected;
    bit by_results;
    int result_holds;
    int relookup_holds;
    int forced_holds;
    int quiet_slots;
    int rises;
    int resets;

    relookup_holds = 0;
    result_holds = 0;
    by_results = 1'b0;
    forced_holds = 0;
    quiet_slots = 0;
    rises = 0;
    resets = 0;
    expected = 1'b0;
    foreach (kinds[kind]) kinds[kind] = 0;
    foreach (relooks[slot]) begin
      relooks[slot] = 0;
      plain_forces[slot] = 0;
      forced[slot] = 1'b0;
      forcing[slot] = 1'b0;
      quiet[slot] = 1'b0;
      held[slot] = 1'b0;
    end
    rl_valid = '0;
    rl_ready = '0;
    rl_req = '0;
    rl_slot_ref = '0;
    rl_walk_hold = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    relookup_first_rise();

    for (int step = 0; step < 40000; step++) begin
      bit hold_next;
      @(negedge clk);
      cycle++;

      // output of the cycle that just began
      if (rl_hold !== (rl_walk_hold || expected)) begin
        fail($sformatf(
             "relookup hold %0b, expected %0b (walk hold %0b)",
             rl_hold,
             rl_walk_hold || expected,
             rl_walk_hold
             ));
      end
      if (expected && !rl_walk_hold) relookup_holds++;
      if (by_results && !rl_walk_hold) result_holds++;

      // forced walks without relookup past the limit
      foreach (plain_forces[slot]) begin
        if (rl_slot_ref[slot].valid && plain_forces[slot] > RESTART_LIMIT
            && relooks[slot] < RESTART_LIMIT) begin
          if (rl_hold === 1'b1 && !expected && !rl_walk_hold) begin
            fail($sformatf(
                 "relookup hold raised by slot %0d after %0d forced walks without relookup",
                 slot,
                 plain_forces[slot]
                 ));
          end else if (rl_hold === 1'b0 && !quiet[slot]) begin
            quiet[slot] = 1'b1;
            quiet_slots++;
          end
        end
      end

      // reset now and then, which clears every count
      if (step % 9000 == 8999) begin
        rst_n = 1'b0;
        rl_walk_hold = 1'b0;
        @(negedge clk);
        cycle++;
        if (rl_hold !== 1'b0) fail("relookup hold high in reset");
        rst_n = 1'b1;
        resets++;
        expected = 1'b0;
        foreach (relooks[slot]) begin
          relooks[slot] = 0;
          plain_forces[slot] = 0;
          forced[slot] = 1'b0;
          quiet[slot] = 1'b0;
          held[slot] = 1'b0;
          rl_slot_ref[slot] = '0;
        end
        by_results = 1'b0;
        rl_bcast = '0;
        rl_valid = '0;
        rl_walk_hold = 1'b0;
        continue;
      end

      // inputs of this cycle
      if (chance(rl_walk_hold ? 50 : 4)) rl_walk_hold = !rl_walk_hold;
      foreach (rl_slot_ref[slot]) begin
        if (rl_slot_ref[slot].valid ? chance(30) : chance(40)) begin
          rl_slot_ref[slot].valid = !rl_slot_ref[slot].valid;
          relooks[slot] = 0;
          plain_forces[slot] = 0;
          forced[slot] = 1'b0;
          forcing[slot] = chance(250);
          quiet[slot] = 1'b0;
          held[slot] = 1'b0;
        end
      end
      rl_bcast = '0;
      if (chance(60)) begin
        rl_bcast.valid = 1'b1;
        for (int slot = 0; slot < NUM_SLOTS; slot++)
        if (rl_slot_ref[slot].valid && chance(300))
          rl_bcast.slots[slot/L1_SLOTS][slot%L1_SLOTS] = 1'b1;
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        int busy[$];
        rl_valid[core] = 1'b0;
        rl_ready[core] = chance(700);
        rl_req[core]   = '0;
        for (int slot = 0; slot < L1_SLOTS; slot++)
        if (rl_slot_ref[core*L1_SLOTS+slot].valid) busy.push_back(slot);
        if (busy.size() != 0 && chance(120)) begin
          int slot;
          rl_valid[core] = 1'b1;
          rl_req[core].slot = SLOT_W'(busy[random_below(busy.size())]);
          slot = core * L1_SLOTS + int'(rl_req[core].slot);
          rl_req[core].force_walk = chance(forcing[slot] ? 900 : 300);
          rl_req[core].relookup = chance(forcing[slot] ? 60 : 250);
          rl_req[core].vpn = VPN_W'(next_random());
        end
      end

      for (int core = 0; core < NUM_CORES; core++) begin
        if (rl_valid[core] && rl_ready[core]) begin
          int slot;
          slot = core * L1_SLOTS + int'(rl_req[core].slot);
          kinds[{rl_req[core].force_walk, rl_req[core].relookup}]++;
          if (rl_req[core].relookup) relooks[slot]++;
          else if (rl_req[core].force_walk) plain_forces[slot]++;
          if (rl_req[core].force_walk) forced[slot] = 1'b1;
        end
      end

      // hold after this cycle's edge, from the counts after this cycle's lookups
      hold_next  = 1'b0;
      by_results = 1'b0;
      foreach (relooks[slot]) begin
        if (rl_slot_ref[slot].valid && relooks[slot] >= RESTART_LIMIT) begin
          hold_next = 1'b1;
          if (forced[slot]) forced_holds++;
        end
        if (rl_bcast.valid && rl_bcast.slots[slot/L1_SLOTS][slot%L1_SLOTS] && rl_walk_hold)
          held[slot] = 1'b1;
        held[slot] &= rl_slot_ref[slot].valid;
        if (held[slot]) by_results = 1'b1;
      end
      if (by_results) hold_next = 1'b1;
      if (hold_next && !expected) rises++;
      expected = hold_next;
    end

    $display(
        "relookup holds: %0d rises, %0d cycles without the walk hold, %0d with a forced walk, %0d kept by walk results, %0d resets",
        rises, relookup_holds, forced_holds, result_holds, resets);
    $display(
        "lookups: %0d plain, %0d forced, %0d relookups, %0d forced relookups, %0d slots quiet after %0d forced walks",
        kinds[0], kinds[2], kinds[1], kinds[3], quiet_slots, RESTART_LIMIT + 1);
    if (rises < 20) fail("too few relookup holds raised");
    if (relookup_holds == 0) fail("no relookup hold apart from the walk hold");
    if (forced_holds == 0) fail("no relookup hold of a slot with a forced walk");
    if (result_holds == 0) fail("no hold kept by a slot that a walk result reached");
    if (quiet_slots < 100) fail("too few slots with many forced walks without relookup");
    if (kinds[1] == 0 || kinds[2] == 0 || kinds[3] == 0) fail("some kind of lookup never sent");
    if (resets == 0) fail("no reset");
  endtask

  task automatic require(string name, int count, int minimum);
    $display("  %-22s %0d", name, count);
    if (count < minimum) fail($sformatf("%s: %0d seen, at least %0d needed", name, count, minimum));
  endtask

  initial begin
    int seed;
    int stop;
    int next_reset;

    tb_unit_pkg::read_test_args("bcast_random", test_name, seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    void'(next_random());
    if (test_name == "relookup") begin
      cycle  = 0;
      errors = 0;
      set_knobs();
      set_topology();
      clear_inputs();
      clear_reference();
      test_relookup();
      $display("test %s seed %0d, %0d cycles", test_name, seed, cycle);
      tb_unit_pkg::finish_test(errors);
    end
    set_knobs();
    set_topology();

    cycle = 0;
    errors = 0;
    serial_next = 1;
    traffic_on = 1'b0;
    count_local = 0;
    count_broadcast = 0;
    count_blocked = 0;
    count_resets = 0;
    count_hold_refusals = 0;
    count_done = 0;
    count_withheld = 0;
    count_after_withheld = 0;
    worst_broadcast = 0;
    foreach (last_handshake[inst]) last_handshake[inst] = -1;
    rst_n = 1'b1;
    clear_inputs();
    clear_reference();
    #1;
    tree_reset(4);
    traffic_on = 1'b1;
    next_reset = knobs.reset_period != 0 ?
        knobs.reset_period / 2 + random_below(knobs.reset_period) : -1;
    stop = knobs.traffic_cycles + DRAIN_LIMIT;

    forever begin
      @(posedge clk);
      #2;
      cycle++;
      if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
      if (traffic_on && cycle >= knobs.traffic_cycles) traffic_on = 1'b0;
      drive_hold();
      drive();
      #2;
      observe();
      if (!traffic_on && !fences_outstanding() && !any_hold()) break;
      if (cycle >= stop) break;
      if (next_reset >= 0 && cycle >= next_reset && traffic_on) begin
        @(negedge clk);
        tree_reset(2 + random_below(5));
        foreach (last_handshake[inst]) last_handshake[inst] = -1;
        next_reset = cycle + knobs.reset_period / 2 + random_below(knobs.reset_period);
      end
    end

    // quiet tree: every credit home and every apply acked and done
    repeat (knobs.credit_delay_max + 8) begin
      @(posedge clk);
      #2;
      cycle++;
      drive();
      #2;
      observe();
    end
    if (fences_outstanding()) fail("fences still outstanding after the drain");
    for (int inst = 1; inst < knobs.instances; inst++) begin
      for (int direction = 0; direction < 2; direction++)
      for (int cls = 0; cls < SDN_CLASSES; cls++) begin
        if (credit_outstanding[inst][direction][cls] != 0) begin
          fail($sformatf(
               "link of %0d dir %0d class %0d ends with %0d credits out",
               inst,
               direction,
               cls,
               credit_outstanding[inst][direction][cls]
               ));
        end
      end
      if (link_acks[inst] != link_applies[inst] || link_dones[inst] != link_applies[inst]) begin
        fail($sformatf(
             "link of %0d: %0d applies, %0d acks, %0d dones",
             inst,
             link_applies[inst],
             link_acks[inst],
             link_dones[inst]
             ));
      end
    end
    for (int inst = 0; inst < knobs.instances; inst++) begin
      if (tree_expected[inst].size() != 0)
        fail($sformatf("instance %0d missed tree applies", inst));
    end

    $display("test %s seed %0d, %0d cycles", test_name, seed, cycle);
    require("local fences", count_local, knobs.min_local);
    require("broadcast fences", count_broadcast, knobs.min_broadcasts);
    require("responses", count_done, 50);
    require("blocked commands", count_blocked, knobs.min_blocked);
    require("resets", count_resets, knobs.reset_period != 0 ? 3 : 1);
    require("hold refusals", count_hold_refusals, knobs.hold_per_mille != 0 ? 1 : 0);
    require("withheld grants", count_withheld, knobs.evict_per_mille != 0 ? 100 : 0);
    require("grants after one", count_after_withheld, knobs.evict_per_mille != 0 ? 100 : 0);
    $display("  %-22s %0d", "worst broadcast", worst_broadcast);

    tb_unit_pkg::finish_test(errors);
  end

endmodule

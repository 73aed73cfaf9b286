class tb_env;
  // handshake to response valid of a request answered without a lookup
  localparam int QUICK_LATENCY = 2;

  // fences of other cores that the rotation may take ahead of a waiting one
  localparam int ROTATION_LIMIT = 7;

  virtual tb_dut_if vif;
  tb_random rng;
  tb_core_agent cores[NUM_CORES];
  tb_axi_slave axi;
  tb_scoreboard sb;

  longint cycle;
  longint accepted;
  longint answered;
  longint stall_cycles;
  longint last_progress;
  longint hang_cycles;
  bit hung;
  bit bound_checks;
  bit latency_checks;
  longint reset_count;

  // port rules watched every cycle
  bit was_in_reset;
  longint last_stall_cycle;
  int passed_over[NUM_CORES];
  logic [NUM_CORES-1:0] held_resp_ready;
  logic held_ar_ready;
  logic [NUM_CORES-1:0] held_resp_valid;
  logic [NUM_CORES-1:0] held_req_ready;
  logic held_ar_valid;
  logic held_rst_n;
  logic [NUM_CORES-1:0] held_req_valid;
  core_req_t [NUM_CORES-1:0] held_req;

  // read addresses with their handshake cycles, kept while a test asks for them
  bit log_reads;
  longint unsigned read_addr[$];
  longint read_cycle[$];
  longint data_cycle[$];

  function new(virtual tb_dut_if dut, longint unsigned seed);
    vif = dut;
    rng = new(seed);
    foreach (cores[c]) cores[c] = new(c, rng);
    axi = new(rng);
    sb = new();
    cycle = 0;
    accepted = 0;
    answered = 0;
    stall_cycles = 0;
    last_progress = 0;
    hang_cycles = 20000;
    hung = 1'b0;
    bound_checks = 1'b1;
    latency_checks = 1'b1;
    reset_count = 0;
    log_reads = 1'b0;
    was_in_reset = 1'b1;
    last_stall_cycle = -1;
    foreach (passed_over[c]) passed_over[c] = 0;
  endfunction

  // response bound of a translation while memory answers within M cycles
  function longint response_bound();
    longint memory = longint'(axi.response_bound());
    return 4 * 24 * (memory + 8) + 256;
  endfunction

  function bit idle();
    foreach (cores[c]) if (!cores[c].idle()) return 1'b0;
    return 1'b1;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      #(DRIVE_DELAY);
      drive();
      #(SAMPLE_DELAY - 3);
      flip_ready_inputs();
      #1;
      check_ready_paths();
      #1;
      check_request_paths();
      #1;
      sample ();
    end
  endtask

  function void drive();
    logic [NUM_CORES-1:0] req_valid;
    logic [NUM_CORES-1:0] resp_ready;
    core_req_t [NUM_CORES-1:0] req;
    foreach (cores[c]) begin
      bit was_free = cores[c].current == null;
      cores[c].drive();

      // a request held for a later cycle goes back to the queue before it is offered
      if (was_free && cores[c].current != null && cores[c].current.not_before > cycle) begin
        cores[c].queue.push_front(cores[c].current);
        cores[c].current = null;
        cores[c].req_valid = 1'b0;
        cores[c].req = '0;
      end
      req_valid[c] = cores[c].req_valid;
      req[c] = cores[c].req;
      resp_ready[c] = cores[c].resp_ready;
    end
    vif.core_req_valid = req_valid;
    vif.core_req = req;
    vif.core_resp_ready = resp_ready;

    axi.drive(cycle, !vif.rst_n);
    vif.axi_ar_ready = axi.ar_ready;
    vif.axi_r_valid = axi.r_valid;
    vif.axi_r = axi.r_valid ? axi.r : '0;
  endfunction

  function void sample ();
    bit fence_first[NUM_CORES];
    if (!vif.rst_n) begin
      check_reset_outputs();
      foreach (cores[c]) cores[c].drop_in_flight();
      foreach (passed_over[c]) passed_over[c] = 0;
      axi.flush();
      last_progress = cycle;
      was_in_reset  = 1'b1;
      return;
    end
    check_ports();

    // fence answers go to the model ahead of the translations answered in the same cycle
    foreach (cores[c]) sample_accept(c);
    foreach (cores[c]) fence_first[c] = fence_response(c);
    foreach (cores[c]) if (fence_first[c]) sample_response(c);
    foreach (cores[c]) if (!fence_first[c]) sample_response(c);
    if (log_reads && vif.axi_ar_valid && axi.ar_ready) begin
      read_addr.push_back(longint'(vif.axi_ar.addr));
      read_cycle.push_back(cycle);
    end
    if (log_reads && vif.axi_r_valid && vif.axi_r_ready) data_cycle.push_back(cycle);
    axi.sample(cycle, vif.axi_ar_valid, vif.axi_ar, vif.axi_r_ready);

    if (!idle() && cycle - last_progress > hang_cycles && !hung) begin
      hung = 1'b1;
      tb_log::error($sformatf("no request accepted or answered for %0d cycles", hang_cycles));
      report_outstanding();
    end
    if (bound_checks) check_bounds();
  endfunction

  function void check_ports();
    check_first_cycle();
    check_fence_grants();
    mark_quick_requests();
  endfunction

  function void check_first_cycle();
    if (was_in_reset && (vif.core_req_ready != '0 || vif.axi_r_ready))
      tb_log::error($sformatf(
                    "ready outputs high in the first cycle after reset: core_req_ready %b r_ready %b",
                    vif.core_req_ready,
                    vif.axi_r_ready
                    ));
    was_in_reset = 1'b0;
  endfunction

  // A waiting fence with rs1 x0 and no broadcast meets no admission condition that another core
  // fence does not also meet, so it is eligible in every cycle in which another is taken. The
  // retry and the tree take turns that the ports do not show, so only core fences are counted.
  function void check_fence_grants();
    int granted = 0;
    foreach (cores[c])
    if (vif.core_req_valid[c] && vif.core_req_ready[c] && vif.core_req[c].op != OP_TRANSLATE)
      granted++;
    if (granted > 1)
      tb_log::error($sformatf(
                    "%0d fences taken in one cycle: valid %b ready %b",
                    granted,
                    vif.core_req_valid,
                    vif.core_req_ready
                    ));
    foreach (cores[c]) begin
      core_req_t req = vif.core_req[c];
      if (!vif.core_req_valid[c] || vif.core_req_ready[c] || req.op == OP_TRANSLATE ||
          !req.rs1_x0 || req.broadcast) begin
        passed_over[c] = 0;
        continue;
      end
      passed_over[c] += granted;
      if (passed_over[c] > ROTATION_LIMIT && passed_over[c] - granted <= ROTATION_LIMIT)
        tb_log::error($sformatf(
                      "core %0d: %0d fences of other cores taken while its %s waited: %s",
                      c,
                      passed_over[c],
                      req.op.name(),
                      describe_request(
                          req
                      )
                      ));
    end
  endfunction

  // only a request taken alone into an idle block is timed
  function void mark_quick_requests();
    int busy = 0;
    int taken = 0;
    if (!latency_checks) return;
    foreach (cores[c]) begin
      busy += cores[c].in_flight();
      if (cores[c].current != null && vif.core_req_ready[c]) taken++;
    end
    if (busy != 0 || taken != 1) return;
    foreach (cores[c])
    if (cores[c].current != null && vif.core_req_ready[c])
      cores[c].current.quick = answered_without_lookup(cores[c].current.req);
  endfunction

  // Inputs are changed for one step before the sample and then restored. No valid output may
  // follow the ready inputs, and the ready of an offered translation may follow neither them nor
  // the requests of other cores.
  function void flip_ready_inputs();
    held_rst_n = vif.rst_n;
    held_resp_ready = vif.core_resp_ready;
    held_ar_ready = vif.axi_ar_ready;
    held_resp_valid = vif.core_resp_valid;
    held_req_ready = vif.core_req_ready;
    held_ar_valid = vif.axi_ar_valid;
    vif.core_resp_ready = ~held_resp_ready;
    vif.axi_ar_ready = ~held_ar_ready;
  endfunction

  function void check_ready_paths();
    logic [NUM_CORES-1:0] moved = (vif.core_req_ready ^ held_req_ready) & vif.core_req_valid;
    if (held_rst_n && vif.rst_n && (vif.core_resp_valid != held_resp_valid ||
                                    vif.axi_ar_valid != held_ar_valid || moved != '0))
      tb_log::error($sformatf(
                    "outputs follow the ready inputs within a cycle: core_resp_valid %b to %b, ar_valid %b to %b, core_req_ready %b to %b",
                    held_resp_valid,
                    vif.core_resp_valid,
                    held_ar_valid,
                    vif.axi_ar_valid,
                    held_req_ready,
                    vif.core_req_ready
                    ));
    vif.core_resp_ready = held_resp_ready;
    vif.axi_ar_ready = held_ar_ready;

    // idle cores offer an identity translation
    held_req_valid = vif.core_req_valid;
    held_req = vif.core_req;
    foreach (held_req[c])
    if (!held_req_valid[c]) begin
      vif.core_req_valid[c] = 1'b1;
      vif.core_req[c] = '0;
    end
  endfunction

  function void check_request_paths();
    logic [NUM_CORES-1:0] translations = '0;
    logic [NUM_CORES-1:0] moved;
    foreach (held_req[c]) translations[c] = held_req_valid[c] && held_req[c].op == OP_TRANSLATE;
    moved = (vif.core_req_ready ^ held_req_ready) & translations;
    if (held_rst_n && vif.rst_n && moved != '0)
      tb_log::error($sformatf(
                    "ready of offered translations %b follows the requests of other cores: %b to %b",
                    translations,
                    held_req_ready,
                    vif.core_req_ready
                    ));
    vif.core_req_valid = held_req_valid;
    vif.core_req = held_req;
  endfunction

  function void sample_accept(int c);
    tb_core_agent agent = cores[c];
    tb_item item;
    if (agent.current == null || !vif.core_req_ready[c]) return;
    item = agent.current;
    item.accept_cycle = cycle;
    item.version_low = sb.version_floor;
    item.stall_mark = stall_cycles;
    item.port_stall_mark = agent.port_stalls;
    agent.outstanding[item.req.id] = item;
    agent.current = null;
    sb.accept(item);
    accepted++;
    last_progress = cycle;
  endfunction

  function bit fence_response(int c);
    tb_item item = cores[c].outstanding[vif.core_resp[c].id];
    return vif.core_resp_valid[c] && item != null && item.req.op != OP_TRANSLATE;
  endfunction

  function void sample_response(int c);
    tb_core_agent agent = cores[c];
    tb_item item;
    core_resp_t resp;

    if (!vif.core_resp_valid[c]) return;
    resp = vif.core_resp[c];
    item = agent.outstanding[resp.id];
    if (item != null && item.valid_cycle < 0) begin
      item.valid_cycle = cycle;
      item.port_stalls = agent.port_stalls - item.port_stall_mark;
      if (item.quick && cycle - item.accept_cycle > longint'(QUICK_LATENCY))
        tb_log::error($sformatf(
                      "core %0d %s id %0d: answered %0d cycles after its handshake in an idle block, at most %0d: %s",
                      c,
                      item.name,
                      item.req.id,
                      cycle - item.accept_cycle,
                      QUICK_LATENCY,
                      describe_request(
                          item.req
                      )
                      ));
    end

    // the bound leaves out every cycle in which any core holds a response back
    if (!agent.resp_ready) begin
      if (last_stall_cycle != cycle) stall_cycles++;
      last_stall_cycle = cycle;
      agent.port_stalls++;
      return;
    end
    if (item == null) begin
      tb_log::error($sformatf(
                    "core %0d: response with id %0d, which has no request outstanding: %s",
                    c,
                    resp.id,
                    describe_response(
                        resp
                    )
                    ));
      return;
    end
    item.answer_cycle = cycle;
    sb.check(item, resp);
    agent.outstanding[resp.id] = null;
    answered++;
    last_progress = cycle;
  endfunction

  function void check_reset_outputs();
    if (vif.core_req_ready != '0 || vif.core_resp_valid != '0 || vif.axi_ar_valid || vif.axi_r_ready)
      tb_log::error($sformatf(
                    "outputs active in reset: core_req_ready %b core_resp_valid %b ar_valid %b r_ready %b",
                    vif.core_req_ready,
                    vif.core_resp_valid,
                    vif.axi_ar_valid,
                    vif.axi_r_ready
                    ));
  endfunction

  // allows the cycles in which any core held back a response
  function void check_bounds();
    longint bound = response_bound();
    foreach (cores[c])
    foreach (cores[c].outstanding[i]) begin
      tb_item item = cores[c].outstanding[i];
      if (item != null && !item.late_reported &&
          cycle - item.accept_cycle - (stall_cycles - item.stall_mark) > bound) begin
        item.late_reported = 1'b1;
        tb_log::error($sformatf(
                      "core %0d %s id %0d: no response %0d cycles after acceptance: %s",
                      c,
                      item.name,
                      item.req.id,
                      bound,
                      describe_request(
                          item.req
                      )
                      ));
      end
    end
  endfunction

  function void report_outstanding();
    int shown = 0;
    foreach (cores[c])
    foreach (cores[c].outstanding[i]) begin
      tb_item item = cores[c].outstanding[i];
      if (item != null && shown < 16) begin
        shown++;
        tb_log::info($sformatf(
                     "  waiting: core %0d id %0d %s accepted in cycle %0d: %s",
                     c,
                     i,
                     item.name,
                     item.accept_cycle,
                     describe_request(
                         item.req
                     )
                     ));
      end
    end
    tb_log::info(
        $sformatf(
        "  axi reads outstanding %0d, waiting for r %0d", axi.outstanding, axi.waiting.size()));
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task wait_idle(longint limit, string what);
    longint start = cycle;
    while (!idle() && !hung) begin
      @(posedge vif.clk);
      if (cycle - start > limit) begin
        hung = 1'b1;
        tb_log::error($sformatf("%s: traffic not drained after %0d cycles", what, limit));
        report_outstanding();
      end
    end
  endtask

  // asynchronous assertion inside a cycle, release just after an edge
  task assert_reset(int offset);
    @(posedge vif.clk);
    repeat (offset) #1;
    vif.rst_n = 1'b0;
    reset_count++;
  endtask

  task release_reset();
    @(posedge vif.clk);
    #(DRIVE_DELAY + 1);
    vif.rst_n = 1'b1;
  endtask

  task reset_dut(int cycles, int offset);
    assert_reset(offset);
    repeat (cycles - 1) @(posedge vif.clk);
    release_reset();
  endtask

  function void set_rates(int valid_percent, int ready_percent);
    foreach (cores[c]) begin
      cores[c].valid_percent = valid_percent;
      cores[c].ready_percent = ready_percent;
    end
  endfunction

  function void randomize_rates();
    foreach (cores[c]) begin
      cores[c].valid_percent = rng.range(20, 100);
      cores[c].ready_percent = rng.range(40, 100);
    end
    axi.ar_ready_percent = rng.range(40, 100);
    axi.r_valid_percent  = rng.range(40, 100);
  endfunction
endclass

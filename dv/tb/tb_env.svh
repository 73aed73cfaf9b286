class tb_env;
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
  longint reset_count;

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
    reset_count = 0;
    log_reads = 1'b0;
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
      #(SAMPLE_DELAY);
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
      axi.flush();
      last_progress = cycle;
      return;
    end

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
    if (bound_checks && cycle % 64 == 0) check_bounds();
  endfunction

  function void sample_accept(int c);
    tb_core_agent agent = cores[c];
    tb_item item;
    if (agent.current == null || !vif.core_req_ready[c]) return;
    item = agent.current;
    item.accept_cycle = cycle;
    item.version_low = sb.version_floor;
    item.stall_mark = stall_cycles;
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
    if (item != null && item.valid_cycle < 0) item.valid_cycle = cycle;
    if (!agent.resp_ready) begin
      stall_cycles++;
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

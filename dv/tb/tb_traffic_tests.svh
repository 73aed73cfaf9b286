class tb_random_test extends tb_test;
  longint requests;
  longint issued;

  function new(tb_env test_env);
    super.new(test_env);
    requests = 200000;
    issued   = 0;
  endfunction

  virtual function void configure();
    void'($value$plusargs("requests=%d", requests));
    malformed = 0.05;
    axi_error = 0.01;
  endfunction

  virtual function void build();
    int targets = dkt_dpi_build_world(8, 40, 4);
    if (targets < 1000) tb_log::error($sformatf("test setup: only %0d targets built", targets));
  endfunction

  function void feed(int depth);
    foreach (env.cores[c])
    while (env.cores[c].queue.size() < depth && issued < requests) begin
      request_bits_t bits;
      dkt_dpi_random_request(c, bits);
      void'(send(c, unpack_request(bits), $sformatf("request %0d", issued)));
      issued++;
    end
  endfunction

  task traffic(longint cycles);
    longint stop = env.cycle + cycles;
    while (env.cycle < stop && issued < requests && !env.hung) begin
      feed(2);
      if (env.cycle % 4096 == 0) env.randomize_rates();
      @(posedge env.vif.clk);
    end
  endtask

  virtual task body();
    env.axi.latency_min = 1;
    env.axi.latency_max = 12;
    env.randomize_rates();
    traffic(64'h7fff_ffff_ffff);
    drain("random traffic");
    tb_log::info($sformatf("%0d reads answered with an error", env.axi.error_replies));
    if (env.sb.checked != longint'(requests))
      tb_log::error($sformatf("%0d requests issued, %0d answered", requests, env.sb.checked));
  endtask
endclass

// reset in mid-traffic, and a request offered in the first cycle after it
class tb_reset_test extends tb_random_test;
  function new(tb_env test_env);
    super.new(test_env);
    requests = 1000000;
  endfunction

  virtual function void configure();
    super.configure();
    malformed = 0.02;
    axi_error = 0.005;
  endfunction

  virtual function void build();
    int targets = dkt_dpi_build_world(6, 24, 3);
    if (targets < 500) tb_log::error($sformatf("test setup: only %0d targets built", targets));
  endfunction

  virtual task body();
    tb_item first[NUM_CORES];
    int taken;
    env.axi.latency_min = 1;
    env.axi.latency_max = 10;

    for (int round = 0; round < 4 && !env.hung; round++) begin
      env.randomize_rates();
      traffic(longint'(rng.range(1500, 5000)));

      // every core offers a request through the reset and in the first cycle after it
      env.assert_reset(rng.range(2, 7));
      env.set_rates(100, 100);
      repeat (rng.range(0, 4)) @(posedge env.vif.clk);
      feed(1);
      @(posedge env.vif.clk);
      env.release_reset();
      foreach (env.cores[c]) begin
        first[c] = env.cores[c].current;
        if (first[c] == null) tb_log::error($sformatf("core %0d offers nothing after reset", c));
      end
      #(SAMPLE_DELAY);
      taken = 0;
      foreach (first[c]) if (first[c] != null && first[c].accept_cycle >= 0) taken++;
      tb_log::info($sformatf(
                   "%0d of %0d cores had their request taken in the first cycle after reset",
                   taken,
                   NUM_CORES
                   ));
      traffic(longint'(rng.range(500, 1500)));
      drain($sformatf("after reset %0d", round));
      foreach (first[c])
      if (first[c] != null && !first[c].answered)
        tb_log::error($sformatf(
                      "core %0d: request offered in the first cycle after reset not answered", c));
    end
  endtask
endclass

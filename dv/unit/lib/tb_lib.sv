module tb_lib;

  localparam int COMB_CASES = 5;
  localparam int RANDOM_ROUNDS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ARB_W = 5;
  localparam int ARB_INDEX_W = $clog2(ARB_W);
  localparam int AGE_W = 6;
  localparam int AGE_INDEX_W = $clog2(AGE_W);
  localparam int FIFO_W = 8;
  localparam int FIFO_DEPTHS[2] = '{3, 4};
  localparam int RAM_CASES = 6;

  function automatic int comb_width(int index);
    case (index)
      0: return 2;
      1: return 5;
      2: return 8;
      3: return 13;
      default: return 64;
    endcase
  endfunction

  // ram shapes: flops, the L2 bank, and one of each macro shape
  function automatic int ram_data_w(int index);
    case (index)
      0: return 16;
      1: return 1040;
      2: return 100;
      3: return 40;
      4: return 300;
      default: return 39;
    endcase
  endfunction

  function automatic int ram_depth(int index);
    case (index)
      0: return 20;
      1: return 128;
      2: return 64;
      3: return 256;
      4: return 256;
      default: return 2048;
    endcase
  endfunction

  logic clk;
  logic rst_n;
  string test_name;
  int unsigned seed;
  int errors;
  int cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog expired after %0d cycles", cycles);
      $finish;
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $error("%s", message);
    end
  endtask

  // random helpers
  function automatic logic [63:0] random_bits(int width);
    logic [63:0] value;
    int density;
    value   = {$urandom, $urandom};
    density = $urandom_range(0, 3);
    for (int step = 0; step < density; step++) begin
      value &= {$urandom, $urandom};
    end
    if (width < 64) begin
      value &= (64'd1 << width) - 1;
    end
    return value;
  endfunction

  // combinational primitives
  event comb_start;
  int   comb_done;

  for (genvar case_index = 0; case_index < COMB_CASES; case_index++) begin : g_comb
    localparam int W = comb_width(case_index);
    localparam int INDEX_W = $clog2(W);

    logic [W-1:0] in_bits;
    logic [W-1:0] prefix;
    logic [W-1:0] grant;
    logic [INDEX_W-1:0] index;
    logic found;
    logic all_done;
    logic any_match;

    dkt_prefix_or #(
      .WIDTH(W)
    ) u_prefix_or (
      .in_i (in_bits),
      .out_o(prefix)
    );

    dkt_find_first #(
      .WIDTH(W)
    ) u_find_first (
      .req_i  (in_bits),
      .grant_o(grant),
      .index_o(index),
      .found_o(found)
    );

    dkt_all_done #(
      .WIDTH(W)
    ) u_all_done (
      .in_i  (in_bits),
      .done_o(all_done)
    );

    dkt_any_match #(
      .WIDTH(W)
    ) u_any_match (
      .in_i (in_bits),
      .any_o(any_match)
    );

    task automatic check_value(logic [W-1:0] value);
      logic [W-1:0] expect_prefix;
      logic [W-1:0] expect_grant;
      int expect_index;
      logic seen;
      logic expect_all;

      in_bits = value;
      #1;

      seen = 1'b0;
      expect_all = 1'b1;
      expect_index = 0;
      expect_grant = '0;
      for (int slot = 0; slot < W; slot++) begin
        if (value[slot] && !seen) begin
          expect_grant[slot] = 1'b1;
          expect_index = slot;
        end
        seen = seen | value[slot];
        expect_prefix[slot] = seen;
        expect_all = expect_all & value[slot];
      end

      if (prefix !== expect_prefix) begin
        fail($sformatf("prefix_or w%0d in %h got %h", W, value, prefix));
      end
      if (grant !== expect_grant || found !== seen || (seen && int'(index) != expect_index)) begin
        fail($sformatf("find_first w%0d in %h got %h/%0d/%b", W, value, grant, index, found));
      end
      if (all_done !== expect_all || any_match !== seen) begin
        fail($sformatf("reductions w%0d in %h got all %b any %b", W, value, all_done, any_match));
      end
    endtask

    initial begin
      in_bits = '0;
      @(comb_start);
      if (W <= 13) begin
        for (int value = 0; value < (1 << W); value++) begin
          check_value(W'(value));
        end
      end else begin
        for (int round = 0; round < RANDOM_ROUNDS; round++) begin
          check_value(W'(random_bits(W)));
        end
      end
      comb_done++;
    end
  end

  // round-robin arbiter
  logic [ARB_W-1:0] arb_req;
  logic arb_advance;
  logic [ARB_W-1:0] arb_grant;
  logic [ARB_INDEX_W-1:0] arb_index;
  logic arb_found;

  dkt_rr_arb #(
    .WIDTH(ARB_W)
  ) u_rr_arb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb_req),
    .advance_i(arb_advance),
    .grant_o  (arb_grant),
    .index_o  (arb_index),
    .found_o  (arb_found)
  );

  // age matrix
  logic [AGE_W-1:0] age_alloc;
  logic [AGE_W-1:0] age_req;
  logic [AGE_W-1:0] age_oldest;
  logic age_found;
  logic [AGE_INDEX_W-1:0] age_index;

  dkt_age_matrix #(
    .WIDTH(AGE_W)
  ) u_age_matrix (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .alloc_i (age_alloc),
    .req_i   (age_req),
    .oldest_o(age_oldest),
    .found_o (age_found),
    .index_o (age_index)
  );

  // fifos
  event fifo_start;
  int   fifo_done;

  for (genvar fifo_index = 0; fifo_index < 2; fifo_index++) begin : g_fifo
    localparam int DEPTH = FIFO_DEPTHS[fifo_index];
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic in_valid;
    logic in_ready;
    logic [FIFO_W-1:0] in_data;
    logic out_valid;
    logic out_ready;
    logic [FIFO_W-1:0] out_data;
    logic [COUNT_W-1:0] count;
    logic [FIFO_W-1:0] queue[$];
    logic expect_ready;
    int pushes;

    dkt_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(DEPTH)
    ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
    );

    initial begin
      in_valid = 1'b0;
      in_data = '0;
      out_ready = 1'b0;
      expect_ready = 1'b0;
      pushes = 0;
      @(fifo_start);
      // the start event comes one edge after reset release
      expect_ready = 1'b1;
      for (int round = 0; round < RANDOM_ROUNDS; round++) begin
        logic push;
        logic pop;

        @(negedge clk);
        if (!rst_n) begin
          queue = {};
          expect_ready = 1'b0;
          if (in_ready || out_valid || count != 0) begin
            fail($sformatf("fifo d%0d not idle in reset", DEPTH));
          end
          continue;
        end

        in_valid  = $urandom_range(0, 3) != 0;
        in_data   = FIFO_W'($urandom);
        out_ready = $urandom_range(0, 3) == 0 || round % 400 > 200;
        #1;

        if (in_ready !== expect_ready || out_valid !== (queue.size() != 0)
            || int'(count) != queue.size()) begin
          fail($sformatf(
               "fifo d%0d status ready %b valid %b count %0d, expected %b/%0d",
               DEPTH,
               in_ready,
               out_valid,
               count,
               expect_ready,
               queue.size()
               ));
        end
        if (out_valid && out_data !== queue[0]) begin
          fail($sformatf("fifo d%0d data %h expected %h", DEPTH, out_data, queue[0]));
        end

        // handshakes are sampled here because resets land just after the edge
        push = in_valid && expect_ready;
        pop  = out_ready && queue.size() != 0;
        if (pop) begin
          void'(queue.pop_front());
        end
        if (push) begin
          queue.push_back(in_data);
          pushes++;
        end
        expect_ready = queue.size() < DEPTH;
      end
      if (pushes < RANDOM_ROUNDS / 4) begin
        fail($sformatf("fifo d%0d saw only %0d pushes", DEPTH, pushes));
      end
      in_valid = 1'b0;
      fifo_done++;
    end
  end

  // rams
  event ram_start;
  int   ram_done;

  for (genvar ram_index = 0; ram_index < RAM_CASES; ram_index++) begin : g_ram
    localparam int DATA_W = ram_data_w(ram_index);
    localparam int DEPTH = ram_depth(ram_index);
    localparam int ADDR_W = $clog2(DEPTH);

    logic en;
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] wdata;
    logic [DATA_W-1:0] rdata;
    logic [DATA_W-1:0] shadow[DEPTH];
    logic written[DEPTH];
    logic [DATA_W-1:0] expect_data;
    logic check_next;
    int reads;

    dkt_ram_sp #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
    ) u_ram (
      .clk_i  (clk),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
    );

    initial begin
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      check_next = 1'b0;
      reads = 0;
      for (int word = 0; word < DEPTH; word++) begin
        written[word] = 1'b0;
      end
      @(ram_start);
      for (int round = 0; round < RANDOM_ROUNDS; round++) begin
        @(negedge clk);
        if (check_next) begin
          if (rdata !== expect_data) begin
            fail($sformatf("ram %0dx%0d read %h expected %h", DEPTH, DATA_W, rdata, expect_data));
          end
          reads++;
        end

        en   = $urandom_range(0, 3) != 0;
        we   = $urandom_range(0, 1) == 0 || round < DEPTH / 2;
        addr = ADDR_W'($urandom_range(0, DEPTH - 1));
        for (int chunk = 0; chunk < DATA_W; chunk += 32) begin
          wdata = (wdata << 32) | DATA_W'($urandom);
        end

        check_next = en && !we && written[addr];
        if (en && !we) begin
          expect_data = shadow[addr];
        end
        if (en && we) begin
          shadow[addr]  = wdata;
          written[addr] = 1'b1;
        end
      end
      @(negedge clk);
      en = 1'b0;
      if (reads < RANDOM_ROUNDS / 20) begin
        fail($sformatf("ram %0dx%0d checked only %0d reads", DEPTH, DATA_W, reads));
      end
      ram_done++;
    end
  end

  // sequential models
  function automatic logic select_wrong(logic found, logic [63:0] one_hot, logic [7:0] index,
                                        logic expect_found, int expect_index);
    return found !== expect_found
        || (expect_found && (one_hot !== 64'(1) << expect_index || int'(index) != expect_index))
        || (!expect_found && one_hot !== '0);
  endfunction

  task automatic run_rr_arb();
    int start;
    int grants[ARB_W];
    for (int slot = 0; slot < ARB_W; slot++) begin
      grants[slot] = 0;
    end
    start = 0;

    for (int round = 0; round < RANDOM_ROUNDS; round++) begin
      int   expect_index;
      logic expect_found;

      @(negedge clk);
      if (round % 5000 == 2500) begin
        rst_n = 1'b0;
        start = 0;
        @(negedge clk);
        rst_n = 1'b1;
      end

      arb_req = ARB_W'(random_bits(ARB_W));
      if (round % 1000 < 100) begin
        arb_req = '1;
      end
      arb_advance = $urandom_range(0, 3) != 0;
      #1;

      expect_found = 1'b0;
      expect_index = 0;
      for (int step = 0; step < ARB_W; step++) begin
        int slot;
        slot = (start + step) % ARB_W;
        if (arb_req[slot] && !expect_found) begin
          expect_found = 1'b1;
          expect_index = slot;
        end
      end

      if (select_wrong(arb_found, 64'(arb_grant), 8'(arb_index), expect_found, expect_index)) begin
        fail($sformatf("rr_arb req %b start %0d got %b/%0d", arb_req, start, arb_grant, arb_index));
      end

      if (arb_advance && expect_found) begin
        start = (expect_index + 1) % ARB_W;
        grants[expect_index]++;
      end
    end

    for (int slot = 0; slot < ARB_W; slot++) begin
      if (grants[slot] < RANDOM_ROUNDS / (4 * ARB_W)) begin
        fail($sformatf("rr_arb slot %0d won only %0d times", slot, grants[slot]));
      end
    end
  endtask

  task automatic run_age_matrix();
    longint stamp[AGE_W];
    longint now;

    for (int slot = 0; slot < AGE_W; slot++) begin
      stamp[slot] = longint'(slot);
    end
    now = longint'(AGE_W);

    for (int round = 0; round < RANDOM_ROUNDS; round++) begin
      int   expect_index;
      logic expect_found;

      @(negedge clk);
      if (round % 5000 == 2500) begin
        rst_n = 1'b0;
        for (int slot = 0; slot < AGE_W; slot++) begin
          stamp[slot] = longint'(slot);
        end
        @(negedge clk);
        rst_n = 1'b1;
      end

      age_alloc = $urandom_range(0, 2) == 0 ? AGE_W'(random_bits(AGE_W)) : '0;
      age_req   = AGE_W'(random_bits(AGE_W));
      #1;

      expect_found = 1'b0;
      expect_index = 0;
      for (int slot = 0; slot < AGE_W; slot++) begin
        if (age_req[slot] && (!expect_found || stamp[slot] < stamp[expect_index])) begin
          expect_found = 1'b1;
          expect_index = slot;
        end
      end

      if (select_wrong(age_found, 64'(age_oldest), 8'(age_index), expect_found, expect_index)) begin
        fail($sformatf(
             "age_matrix req %b got %b/%0d expected slot %0d",
             age_req,
             age_oldest,
             age_index,
             expect_index
             ));
      end

      for (int slot = 0; slot < AGE_W; slot++) begin
        if (age_alloc[slot]) begin
          stamp[slot] = now + longint'(slot);
        end
      end
      now += longint'(AGE_W);
    end
    age_alloc = '0;
  endtask

  task automatic pulse_resets();
    for (int pulse = 0; pulse < 8; pulse++) begin
      repeat ($urandom_range(200, 2000)) @(posedge clk);
      #2 rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      #2 rst_n = 1'b1;
    end
  endtask

  // test selection
  initial begin
    rst_n = 1'b0;
    cycles = 0;
    errors = 0;
    comb_done = 0;
    fifo_done = 0;
    ram_done = 0;
    arb_req = '0;
    arb_advance = 1'b0;
    age_alloc = '0;
    age_req = '0;

    tb_unit_pkg::read_test_args("comb", test_name, seed);
    void'($urandom(seed));
    $display("running %s with seed %0d", test_name, seed);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "comb": begin
        ->comb_start;
        wait (comb_done == COMB_CASES);
      end
      "rr_arb": run_rr_arb();
      "age_matrix": run_age_matrix();
      "fifo": begin
        ->fifo_start;
        fork
          pulse_resets();
        join_none
        wait (fifo_done == 2);
      end
      "ram": begin
        ->ram_start;
        wait (ram_done == RAM_CASES);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    tb_unit_pkg::finish_test(errors);
  end

endmodule

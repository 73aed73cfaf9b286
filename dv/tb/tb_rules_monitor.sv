package tb_rules_pkg;
  import dkt_pkg::*;

  // the urgent scrubber moves a floor within two sweeps, and a retry comes at most 27 cycles later
  localparam longint PARK_WAIT = 2 * 1542 + 27;

  // A fence offered while no fence is granted, the hold is low and every core accepts its
  // responses waits for the G-TLB probes of the oldest applied fence at most (two cycles to the
  // probe, four reads every other cycle, two to finish), plus one eviction cycle.
  localparam longint ADMISSION_WAIT = 2 + 4 * 2 + 2 + 1;

  // a hold level seen on a link lags the instance that raised or dropped it (two hops)
  localparam longint HOLD_LAG = 16;

  // fences taken ahead of a hold within the fence pipeline and the rotation
  localparam int HOLD_LOOKBACK = 32;

`ifndef TB_NO_TAPS
  // levels tapped inside the block in the single-instance testbench
  logic restart_hold;
  longint last_park;
  longint cycle;
`endif

  // -2 names the instance, -1 its up port, and 0 or more a down port
  function automatic string port_name(int node, int port);
    if (port == -2) return $sformatf("instance %0d", node);
    if (port == -1) return $sformatf("instance %0d up port", node);
    return $sformatf("instance %0d down port %0d", node, port);
  endfunction

  function automatic longint walk_time(longint memory);
    return 24 * (memory + 8);
  endfunction

  function automatic longint response_bound(longint memory);
    return 4 * walk_time(memory) + 256;
  endfunction
endpackage

// rules of doc/interface.rst seen at the core and AXI ports of one instance
module tb_rules_monitor
  import dkt_pkg::*;
#(
  parameter int NODE      = 0,
  parameter bit ADMISSION = 1'b0
) (
  input  logic     clk,
         tb_dut_if dut,
`ifndef TB_NO_TAPS
  input  logic     hold,
`endif
  output logic     stall,
  output int       fences,
  output int       open_broadcasts,
  output longint   memory
);
  longint cycle;
  bit first_cycle;

  // translation ready
  longint handshake_cycle[NUM_CORES][2];
  longint handshake_seq[NUM_CORES][2];
  logic [REQ_ID_W-1:0] handshake_id[NUM_CORES][2];
  longint seq[NUM_CORES];
  longint id_seq[NUM_CORES][1<<REQ_ID_W];
  bit id_formed[NUM_CORES][1<<REQ_ID_W];
  bit id_broadcast[NUM_CORES][1<<REQ_ID_W];
  longint stall_total;
  longint stall_at[NUM_CORES][2];
  bit ready_reported[NUM_CORES];
  longint longest_ready_wait;

  // memory latency and ids
  longint ar_first[NUM_WALKERS];
  bit ar_waiting[NUM_WALKERS];
  bit id_busy[NUM_WALKERS];
  longint read_issue[NUM_WALKERS];
  longint memory_seen;

  // fence admission
  longint refused_run;
  longint longest_refused_run;

  function automatic bit is_fence(core_req_t req);
    return req.op != OP_TRANSLATE;
  endfunction

  always_comb begin
    stall  = 1'b0;
    fences = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (dut.core_resp_valid[c] && !dut.core_resp_ready[c]) stall = 1'b1;
      if (dut.core_req_valid[c] && dut.core_req_ready[c] && is_fence(dut.core_req[c])) fences++;
    end
  end

  function automatic void clear();
    foreach (handshake_cycle[c]) begin
      handshake_cycle[c] = '{-1, -1};
      handshake_seq[c]   = '{-1, -1};
      seq[c]             = 0;
      ready_reported[c]  = 1'b0;
      foreach (id_seq[c][i]) begin
        id_seq[c][i]       = -1;
        id_formed[c][i]    = 1'b0;
        id_broadcast[c][i] = 1'b0;
      end
    end
    foreach (id_busy[i]) begin
      id_busy[i]    = 1'b0;
      ar_waiting[i] = 1'b0;
    end
    open_broadcasts = 0;
    refused_run = 0;
  endfunction

  initial begin
    cycle = 0;
    stall_total = 0;
    memory_seen = 1;
    memory = 1;
    longest_ready_wait = 0;
    longest_refused_run = 0;
    first_cycle = 1'b0;
    clear();
  end

  // ready for a translation
  function automatic void check_ready(int c);
    longint waited;
    longint bound;
    bit left;
    if (!dut.core_req_valid[c] || dut.core_req_ready[c] || is_fence(dut.core_req[c])) begin
      ready_reported[c] = 1'b0;
      return;
    end
    if (first_cycle || ready_reported[c]) return;

    left = handshake_seq[c][1] < 0;
    for (int k = 0; k < 2 && !left; k++) begin
      logic [REQ_ID_W-1:0] id = handshake_id[c][k];
      if (id_seq[c][id] != handshake_seq[c][k] || id_formed[c][id]) left = 1'b1;
    end
    if (left) begin
      ready_reported[c] = 1'b1;
      tb_pkg::tb_log::error($sformatf(
                            "instance %0d core %0d: ready low for a translation while the slice holds fewer than two translations that have no response yet",
                            NODE,
                            c
                            ));
      return;
    end

    waited = cycle - handshake_cycle[c][1] - (stall_total - stall_at[c][1]);
    if (waited > longest_ready_wait) longest_ready_wait = waited;
    bound = tb_rules_pkg::response_bound(memory) + 1;
    if (waited > bound) begin
      ready_reported[c] = 1'b1;
      tb_pkg::tb_log::error($sformatf(
                            "instance %0d core %0d: ready for a translation still low %0d cycles after the handshake of the translation in the first stage, bound %0d (M %0d)",
                            NODE,
                            c,
                            waited,
                            bound,
                            memory
                            ));
    end
  endfunction

  function automatic void note_core(int c);
    core_req_t  req = dut.core_req[c];
    core_resp_t resp = dut.core_resp[c];

    if (dut.core_resp_valid[c]) begin
      id_formed[c][resp.id] = 1'b1;
      if (dut.core_resp_ready[c] && id_broadcast[c][resp.id]) begin
        id_broadcast[c][resp.id] = 1'b0;
        open_broadcasts--;
      end
    end

    if (dut.core_req_valid[c] && dut.core_req_ready[c]) begin
      id_seq[c][req.id] = seq[c];
      id_formed[c][req.id] = 1'b0;
      if (is_fence(req) && req.broadcast) begin
        id_broadcast[c][req.id] = 1'b1;
        open_broadcasts++;
      end
      if (!is_fence(req)) begin
        handshake_cycle[c][1] = handshake_cycle[c][0];
        handshake_seq[c][1]   = handshake_seq[c][0];
        handshake_id[c][1]    = handshake_id[c][0];
        stall_at[c][1]        = stall_at[c][0];
        handshake_cycle[c][0] = cycle;
        handshake_seq[c][0]   = seq[c];
        handshake_id[c][0]    = req.id;
        stall_at[c][0]        = stall_total;
      end
      seq[c]++;
    end
  endfunction

  // a read of an id is offered at the earliest in the cycle in which the previous beat is accepted
  function automatic void check_reads();
    logic [AXI_ID_W-1:0] id = dut.axi_ar.id;
    bit beat = dut.axi_r_valid && dut.axi_r_ready;

    if (dut.axi_ar_valid && id_busy[id] && !(beat && dut.axi_r.id == id))
      tb_pkg::tb_log::error($sformatf(
                            "instance %0d: read of id %0d offered (addr %h) while the beat of its read of cycle %0d is not accepted",
                            NODE,
                            id,
                            dut.axi_ar.addr,
                            read_issue[id]
                            ));

    if (dut.axi_ar_valid && !ar_waiting[id] && !id_busy[id]) begin
      ar_waiting[id] = 1'b1;
      ar_first[id]   = cycle;
    end
    if (dut.axi_r_valid && ar_waiting[dut.axi_r.id]) begin
      longint latency = cycle - ar_first[dut.axi_r.id];
      if (latency > memory_seen) memory_seen = latency;
      ar_waiting[dut.axi_r.id] = 1'b0;
    end
    if (beat) id_busy[dut.axi_r.id] = 1'b0;
    if (dut.axi_ar_valid && dut.axi_ar_ready) begin
      id_busy[id]    = 1'b1;
      read_issue[id] = cycle;
    end

    if (stall) stall_total++;

    // reads still waiting count with their age
    memory = memory_seen;
    foreach (ar_waiting[i])
    if (ar_waiting[i] && cycle - ar_first[i] > memory) memory = cycle - ar_first[i];
  endfunction

`ifndef TB_NO_TAPS
  // a core fence refused while nothing else is granted, the hold is low and cores accept
  function automatic void check_admission();
    bit offered = 1'b0;
    bit granted = 1'b0;
    for (int c = 0; c < NUM_CORES; c++)
    if (dut.core_req_valid[c] && is_fence(dut.core_req[c])) begin
      offered = 1'b1;
      if (dut.core_req_ready[c]) granted = 1'b1;
    end
    if (!offered || granted || hold || stall || open_broadcasts >= int'(SDN_TAGS) || first_cycle ||
        (tb_rules_pkg::last_park >= 0 && tb_rules_pkg::cycle - tb_rules_pkg::last_park <= tb_rules_pkg::PARK_WAIT)) begin
      refused_run = 0;
      return;
    end
    refused_run++;
    if (refused_run > longest_refused_run) longest_refused_run = refused_run;
    if (refused_run == tb_rules_pkg::ADMISSION_WAIT + 1)
      tb_pkg::tb_log::error($sformatf(
                            "instance %0d: core fences refused for %0d cycles with no fence granted, the restart hold low, no fence parked and every core accepting its responses",
                            NODE,
                            refused_run
                            ));
  endfunction
`else
  initial
    if (ADMISSION)
      $display(
          "[rules] instance %0d: fence admission not checked, it needs the restart hold and fence park levels inside the block",
          NODE
      );
`endif

  always @(posedge clk) begin
    if (!dut.rst_n) begin
      clear();
      first_cycle <= 1'b1;
    end else begin
      foreach (handshake_cycle[c]) check_ready(c);
`ifndef TB_NO_TAPS
      if (ADMISSION) check_admission();
`endif
      foreach (handshake_cycle[c]) note_core(c);
      check_reads();
      first_cycle <= 1'b0;
    end
    cycle <= cycle + 1;
  end

  final
    $display(
        "[rules] instance %0d: longest translation ready wait %0d cycles, longest fence refusal %0d cycles, M %0d",
        NODE,
        longest_ready_wait,
        longest_refused_run,
        memory
    );
endmodule

// restart hold level against the response bound of the translation that raised it
module tb_rules_hold_check
  import dkt_pkg::*;
#(
  parameter longint LAG      = 0,
  parameter int     INSTANCE = 0,
  parameter int     PORT     = -2
) (
  input logic   clk,
  input logic   rst_n,
  input logic   hold,
  input logic   stall,
  input int     fences,
  input int     open_broadcasts,
  input longint memory
);
  string name;

  initial name = tb_rules_pkg::port_name(INSTANCE, PORT);

  longint cycle;
  longint rise;
  longint held_back;
  longint covering;
  int recent[tb_rules_pkg::HOLD_LOOKBACK];
  bit high;
  bit reported;
  longint longest;

  initial begin
    cycle = 0;
    high = 1'b0;
    longest = 0;
    foreach (recent[i]) recent[i] = 0;
  end

  function automatic void step();
    longint length;
    longint bound;
    if (!rst_n) begin
      high = 1'b0;
      foreach (recent[i]) recent[i] = 0;
      return;
    end
    if (hold && !high) begin
      high = 1'b1;
      reported = 1'b0;
      rise = cycle;
      held_back = 0;
      covering = 2 * RESTART_LIMIT + longint'(open_broadcasts);
      foreach (recent[i]) covering += longint'(recent[i]);
    end
    if (high) begin
      length = cycle - rise - held_back;
      bound = tb_rules_pkg::response_bound(memory) + LAG +
          tb_rules_pkg::walk_time(memory) * covering;
      covering += longint'(fences);
      if (stall) held_back++;
      if (length > longest) longest = length;
      if (length > bound && !reported) begin
        reported = 1'b1;
        tb_pkg::tb_log::error($sformatf(
                              "%s: restart hold high for %0d cycles since cycle %0d without the cycles of held responses, bound %0d (M %0d, %0d fences counted)",
                              name,
                              length,
                              rise,
                              bound,
                              memory,
                              covering
                              ));
      end
      if (!hold) high = 1'b0;
    end
    for (int i = tb_rules_pkg::HOLD_LOOKBACK - 1; i > 0; i--) recent[i] = recent[i-1];
    recent[0] = fences;
  endfunction

  always @(posedge clk) begin
    step();
    cycle <= cycle + 1;
  end

  final $display("[rules] %s: longest restart hold %0d cycles", name, longest);
endmodule

// credit timing at one link port pair of an instance, seen at its own pins
module tb_rules_link_monitor
  import dkt_pkg::*;
#(
  parameter int INSTANCE = 0,
  parameter int PORT     = -1
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        tx_valid,
  input  sdn_flit_t                   tx_flit,
  input  logic      [SDN_CLASSES-1:0] tx_credit,
  input  logic                        rx_valid,
  input  sdn_flit_t                   rx_flit,
  input  logic      [SDN_CLASSES-1:0] rx_credit,
  output logic                        hold_level
);
  string name;

  initial name = tb_rules_pkg::port_name(INSTANCE, PORT);

  int usable[SDN_CLASSES];
  logic [SDN_CLASSES-1:0] counted_q;
  logic response_arrived_q;
  int request_held;
  bit primed;

  initial begin
    primed = 1'b0;
    hold_level = 1'b0;
  end

  function automatic void step();
    int cls;
    if (!rst_n) begin
      foreach (usable[k]) usable[k] = SDN_CREDITS;
      counted_q = '0;
      response_arrived_q = 1'b0;
      request_held = 0;
      hold_level = 1'b0;
      primed = 1'b1;
    end else if (primed) begin
      // a pulse of cycle c pays for a flit valid in cycle c + 2 at the earliest
      if (tx_valid) begin
        cls = is_request_class(tx_flit.msg) ? SDN_CLASS_REQUEST : SDN_CLASS_RESPONSE;
        if (usable[cls] == 0)
          tb_pkg::tb_log::error($sformatf(
                                "%s: %s flit sent without a credit counted two cycles before (msg %0d)",
                                name,
                                cls == SDN_CLASS_REQUEST ? "request-class" : "response-class",
                                tx_flit.msg
                                ));
        else usable[cls]--;
        if (tx_flit.msg == SDN_MSG_HOLD) hold_level = tx_flit.hold;
      end
      foreach (usable[k]) if (counted_q[k]) usable[k]++;
      counted_q = tx_credit;

      // a response-class credit in the cycle after the flit arrives, and only then
      if (response_arrived_q && !rx_credit[SDN_CLASS_RESPONSE])
        tb_pkg::tb_log::error(
            $sformatf(
            "%s: response-class credit not returned in the cycle after the flit arrived", name));
      if (!response_arrived_q && rx_credit[SDN_CLASS_RESPONSE])
        tb_pkg::tb_log::error($sformatf(
                              "%s: response-class credit returned with no response-class flit in the cycle before",
                              name
                              ));
      response_arrived_q = rx_valid && !is_request_class(rx_flit.msg);

      // a request-class credit after the flit has been in the buffer for a cycle at least
      if (rx_credit[SDN_CLASS_REQUEST]) begin
        if (request_held == 0)
          tb_pkg::tb_log::error($sformatf(
                                "%s: request-class credit returned with no request-class flit received in an earlier cycle",
                                name
                                ));
        else request_held--;
      end
      if (rx_valid && is_request_class(rx_flit.msg)) request_held++;
    end
  endfunction

  always @(posedge clk) step();
endmodule

// every instance of the four-instance testbench and its links
module tb_rules_tree
  import dkt_pkg::*;
#(
  parameter int INSTANCES = 4
) (
  input logic                        clk,
        tb_dut_if                    dut_if        [INSTANCES],
  input logic                        up_tx_valid   [INSTANCES],
  input sdn_flit_t                   up_tx_flit    [INSTANCES],
  input logic      [SDN_CLASSES-1:0] up_tx_credit  [INSTANCES],
  input logic                        up_rx_valid   [INSTANCES],
  input sdn_flit_t                   up_rx_flit    [INSTANCES],
  input logic      [SDN_CLASSES-1:0] up_rx_credit  [INSTANCES],
  input logic                        down_tx_valid [INSTANCES][NUM_CHILDREN],
  input sdn_flit_t                   down_tx_flit  [INSTANCES][NUM_CHILDREN],
  input logic      [SDN_CLASSES-1:0] down_tx_credit[INSTANCES][NUM_CHILDREN],
  input logic                        down_rx_valid [INSTANCES][NUM_CHILDREN],
  input sdn_flit_t                   down_rx_flit  [INSTANCES][NUM_CHILDREN],
  input logic      [SDN_CLASSES-1:0] down_rx_credit[INSTANCES][NUM_CHILDREN]
);
  logic   stall          [INSTANCES];
  int     fences         [INSTANCES];
  int     open_broadcasts[INSTANCES];
  longint memory         [INSTANCES];
  logic   up_hold        [INSTANCES];
  logic   down_hold      [INSTANCES] [NUM_CHILDREN];

  logic   any_stall;
  int     all_fences;
  int     all_broadcasts;
  longint worst_memory;

  // no park tap in the tree, where the admission check is off
  initial begin
    tb_rules_pkg::last_park = -1;
    tb_rules_pkg::cycle = 0;
  end

  always_comb begin
    any_stall = 1'b0;
    all_fences = 0;
    all_broadcasts = 0;
    worst_memory = 1;
    for (int i = 0; i < INSTANCES; i++) begin
      any_stall |= stall[i];
      all_fences += fences[i];
      all_broadcasts += open_broadcasts[i];
      if (memory[i] > worst_memory) worst_memory = memory[i];
    end
  end

  for (genvar i = 0; i < INSTANCES; i++) begin : g_instance
    tb_rules_monitor #(
      .NODE(i)
    ) u_core (
      .clk            (clk),
      .dut            (dut_if[i]),
      .hold           (1'b0),
      .stall          (stall[i]),
      .fences         (fences[i]),
      .open_broadcasts(open_broadcasts[i]),
      .memory         (memory[i])
    );

    tb_rules_link_monitor #(
      .INSTANCE(i),
      .PORT    (-1)
    ) u_up (
      .clk       (clk),
      .rst_n     (dut_if[i].rst_n),
      .tx_valid  (up_tx_valid[i]),
      .tx_flit   (up_tx_flit[i]),
      .tx_credit (up_tx_credit[i]),
      .rx_valid  (up_rx_valid[i]),
      .rx_flit   (up_rx_flit[i]),
      .rx_credit (up_rx_credit[i]),
      .hold_level(up_hold[i])
    );

    tb_rules_hold_check #(
      .LAG     (tb_rules_pkg::HOLD_LAG),
      .INSTANCE(i),
      .PORT    (-1)
    ) u_up_hold (
      .clk            (clk),
      .rst_n          (dut_if[i].rst_n),
      .hold           (up_hold[i]),
      .stall          (any_stall),
      .fences         (all_fences),
      .open_broadcasts(all_broadcasts),
      .memory         (worst_memory)
    );

    for (genvar k = 0; k < NUM_CHILDREN; k++) begin : g_port
      tb_rules_link_monitor #(
        .INSTANCE(i),
        .PORT    (k)
      ) u_down (
        .clk       (clk),
        .rst_n     (dut_if[i].rst_n),
        .tx_valid  (down_tx_valid[i][k]),
        .tx_flit   (down_tx_flit[i][k]),
        .tx_credit (down_tx_credit[i][k]),
        .rx_valid  (down_rx_valid[i][k]),
        .rx_flit   (down_rx_flit[i][k]),
        .rx_credit (down_rx_credit[i][k]),
        .hold_level(down_hold[i][k])
      );

      tb_rules_hold_check #(
        .LAG     (tb_rules_pkg::HOLD_LAG),
        .INSTANCE(i),
        .PORT    (k)
      ) u_down_hold (
        .clk            (clk),
        .rst_n          (dut_if[i].rst_n),
        .hold           (down_hold[i][k]),
        .stall          (any_stall),
        .fences         (all_fences),
        .open_broadcasts(all_broadcasts),
        .memory         (worst_memory)
      );
    end
  end
endmodule

// A fence answer against the covered responses that waited on a port since its take-effect. It
// runs under tests that map global leaves, so an ASID fence is taken to cover nothing.
module tb_rules_retire_check
  import dkt_pkg::*;
(
  input logic clk,
  tb_dut_if dut
);
  typedef struct packed {
    int        core;
    core_req_t req;
    longint    handshake;
    longint    answer;
  } fence_t;

  longint cycle;
  core_req_t request[NUM_CORES][NUM_REQ_IDS];
  longint handshake_cycle[NUM_CORES][NUM_REQ_IDS];
  bit open[NUM_CORES][NUM_REQ_IDS];
  longint first_valid[NUM_CORES];
  bit was_valid[NUM_CORES];
  bit was_taken[NUM_CORES];
  fence_t fences[$];

  longint judged;
  longint held_at_effect;
  longint reported;

  function automatic void clear();
    foreach (open[c]) begin
      foreach (open[c][i]) open[c][i] = 1'b0;
      first_valid[c] = -1;
      was_valid[c]   = 1'b0;
      was_taken[c]   = 1'b0;
    end
    fences.delete();
  endfunction

  initial begin
    cycle = 0;
    judged = 0;
    held_at_effect = 0;
    reported = 0;
    clear();
  end

  // A response valid at the answer with its first valid cycle at or before the take-effect was
  // valid in every cycle between them. An answer before t+2 is judged at t+2 the other way round.
  function automatic void judge(fence_t fence);
    longint effect = fence.handshake + 2;
    longint limit = fence.answer < effect ? fence.answer : effect;
    judged++;
    for (int k = 0; k < NUM_CORES; k++) begin
      core_resp_t resp = dut.core_resp[k];
      if (!dut.core_resp_valid[k] || first_valid[k] > limit || !open[k][resp.id]) continue;
      if (!tb_pkg::covers_response(fence.req, request[k][resp.id], resp, 1'b0)) continue;
      reported++;
      tb_pkg::tb_log::error($sformatf(
                            "core %0d fence id %0d handshaken in cycle %0d: response valid in cycle %0d while core %0d still holds a covered translation response id %0d, handshaken in cycle %0d and valid since cycle %0d: %s",
                            fence.core,
                            fence.req.id,
                            fence.handshake,
                            fence.answer,
                            k,
                            resp.id,
                            handshake_cycle[k][resp.id],
                            first_valid[k],
                            tb_pkg::describe_request(
                                request[k][resp.id]
                            )
                            ));
    end
  endfunction

  function automatic void step();
    if (!dut.rst_n) begin
      clear();
      return;
    end

    // first valid cycle of every port before any answer of this cycle is judged
    for (int c = 0; c < NUM_CORES; c++)
    if (dut.core_resp_valid[c] && (!was_valid[c] || was_taken[c])) first_valid[c] = cycle;

    // fence answers
    for (int c = 0; c < NUM_CORES; c++) begin
      core_resp_t resp = dut.core_resp[c];
      if (!dut.core_resp_valid[c] || first_valid[c] != cycle || !open[c][resp.id] ||
          request[c][resp.id].op == OP_TRANSLATE)
        continue;
      foreach (fences[i])
      if (fences[i].core == c && fences[i].req.id == resp.id && fences[i].answer < 0)
        fences[i].answer = cycle;
    end

    // covered responses held across a take-effect edge
    foreach (fences[i])
    if (cycle == fences[i].handshake + 2)
      for (int k = 0; k < NUM_CORES; k++) begin
        core_resp_t resp = dut.core_resp[k];
        if (dut.core_resp_valid[k] && !dut.core_resp_ready[k] && open[k][resp.id] &&
            tb_pkg::covers_response(
                fences[i].req, request[k][resp.id], resp, 1'b0
            ))
          held_at_effect++;
      end

    for (int i = fences.size() - 1; i >= 0; i--)
    if (fences[i].answer >= 0 && cycle >= fences[i].handshake + 2) begin
      judge(fences[i]);
      fences.delete(i);
    end

    // acceptances ahead of handshakes, because an id is free again in the cycle of its acceptance
    for (int c = 0; c < NUM_CORES; c++)
    if (dut.core_resp_valid[c] && dut.core_resp_ready[c]) open[c][dut.core_resp[c].id] = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      core_req_t req = dut.core_req[c];
      if (!dut.core_req_valid[c] || !dut.core_req_ready[c]) continue;
      open[c][req.id] = 1'b1;
      request[c][req.id] = req;
      handshake_cycle[c][req.id] = cycle;
      if (req.op != OP_TRANSLATE)
        fences.push_back('{core: c, req: req, handshake: cycle, answer: -1});
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      was_valid[c] = dut.core_resp_valid[c];
      was_taken[c] = dut.core_resp_valid[c] && dut.core_resp_ready[c];
    end
  endfunction

  always @(posedge clk) begin
    step();
    cycle <= cycle + 1;
  end

  final
    $display(
        "[rules] old answers: %0d fence answers judged, %0d covered responses held across a take-effect edge, %0d still held at the answer",
        judged,
        held_at_effect,
        reported
    );
endmodule


// the lone instance of the single-instance testbench
module tb_rules_single
  import dkt_pkg::*;
(
  input logic clk,
  tb_dut_if dut
);
  logic   stall;
  int     fences;
  int     open_broadcasts;
  longint memory;

  tb_rules_monitor #(
    .NODE     (0),
    .ADMISSION(1'b1)
  ) u_core (
    .clk            (clk),
    .dut            (dut),
`ifndef TB_NO_TAPS
    .hold           (tb_rules_pkg::restart_hold),
`endif
    .stall          (stall),
    .fences         (fences),
    .open_broadcasts(open_broadcasts),
    .memory         (memory)
  );

`ifdef TB_NO_TAPS
  initial
    $display(
        "[rules] restart hold bound not checked, it needs the restart hold level inside the block"
    );
`else
  tb_rules_hold_check u_hold (
    .clk            (clk),
    .rst_n          (dut.rst_n),
    .hold           (tb_rules_pkg::restart_hold),
    .stall          (stall),
    .fences         (fences),
    .open_broadcasts(open_broadcasts),
    .memory         (memory)
  );
`endif

  tb_rules_retire_check u_retire (
    .clk(clk),
    .dut(dut)
  );
endmodule

// forced lookups of every translation that no fence or reset met
module tb_forced_monitor
  import dkt_pkg::*;
  import tb_pkg::tb_forced;
  import tb_pkg::tb_forced_track;
(
  input logic                          clk,
  input logic                          rst_n,
  input logic       [   NUM_CORES-1:0] req_valid,
  input logic       [   NUM_CORES-1:0] req_ready,
  input core_req_t  [   NUM_CORES-1:0] req,
  input logic       [   NUM_CORES-1:0] resp_valid,
  input logic       [   NUM_CORES-1:0] resp_ready,
  input core_resp_t [   NUM_CORES-1:0] resp,
  input logic                          up_valid,
  input logic       [NUM_CHILDREN-1:0] down_valid
);
  localparam int MAX_FORCED = 1;

  tb_forced_track tracks[NUM_CORES][NUM_REQ_IDS];

  // A fence reaches the translations outstanding at its take-effect edge two cycles after its
  // handshake, and a parked one at a later retry, so a fence counts from its handshake until its
  // response is valid, and for translations handshaken up to two cycles later.
  int open_fences;
  longint fence_cycles;
  longint last_fence;

  // Every translation of a core and page outstanding at a forced lookup is charged with it,
  // because followers share their slot's lookups. Charges count per miss slot life, which
  // starts again at each lookup without force_walk and at each relookup, so that two slots of one
  // page do not add up.
  longint slot_life[NUM_CORES][L1_SLOTS];
  longint next_life;

  longint lookups;
  longint forced;
  longint relookups;
  longint shared;
  longint judged;
  longint checked;
  longint exempt;
  longint with_forced;
  longint several_lives;
  longint over_limit;
  longint abandoned;
  int most_forced;
  int most_one_life;

  function automatic void clear();
    foreach (tracks[c, i]) tracks[c][i] = null;
    foreach (slot_life[c, s]) slot_life[c][s] = next_life++;
    open_fences = 0;
    tb_forced::lookups.delete();
  endfunction

  initial begin
    next_life = 0;
    fence_cycles = 0;
    last_fence = -3;
    lookups = 0;
    forced = 0;
    relookups = 0;
    shared = 0;
    judged = 0;
    checked = 0;
    exempt = 0;
    with_forced = 0;
    several_lives = 0;
    over_limit = 0;
    abandoned = 0;
    most_forced = 0;
    most_one_life = 0;
    clear();
  end

  function automatic void charge(tb_forced::lookup_t lookup);
    int core = int'(lookup.core);
    logic [SLOT_W-1:0] slot = lookup.request.slot;
    int owners = 0;
    lookups++;
    if (!lookup.request.force_walk || lookup.request.relookup) slot_life[core][slot] = next_life++;
    if (lookup.request.relookup) relookups++;
    if (!lookup.request.force_walk) return;

    forced++;
    foreach (tracks[core][i])
    if (tracks[core][i] != null && tracks[core][i].owns(lookup.cycle, lookup.request.vpn)) begin
      owners++;
      tracks[core][i].charge(lookup.cycle, slot, slot_life[core][slot]);
    end
    if (owners > 1) shared++;
    if (owners == 0)
      tb_pkg::tb_log::error($sformatf(
                            "core %0d slot %0d: forced lookup of page %h in cycle %0d with no translation of that page outstanding on the core",
                            core,
                            slot,
                            lookup.request.vpn,
                            lookup.cycle
                            ));
  endfunction

  function automatic bit met_fence(tb_forced_track track);
    return track.fenced || fence_cycles != track.mark;
  endfunction

  function automatic void report(tb_forced_track track, int core, string when);
    over_limit++;
    tb_pkg::tb_log::error($sformatf(
                          "core %0d id %0d page %h: %0d forced lookups of one miss slot %s, at most %0d without fences (handshake in cycle %0d, forced lookups in cycles%s): %s",
                          core,
                          track.req.id,
                          track.page(),
                          track.worst,
                          when,
                          MAX_FORCED,
                          track.accept,
                          track.history,
                          tb_pkg::describe_request(
                              track.req
                          )
                          ));
  endfunction

  function automatic void judge(tb_forced_track track, int core, longint cycle);
    track.valid = cycle;
    judged++;
    if (met_fence(track)) begin
      exempt++;
      return;
    end
    checked++;
    if (track.forced > 0) with_forced++;
    if (track.forced > most_forced) most_forced = track.forced;
    if (track.worst > most_one_life) most_one_life = track.worst;
    if (track.forced > track.worst && track.forced > 1) begin
      several_lives++;
      tb_pkg::tb_log::info($sformatf(
                           "core %0d id %0d page %h: forced lookups of several miss slots in cycles%s",
                           core,
                           track.req.id,
                           track.page(),
                           track.history
                           ));
    end
    if (track.worst > MAX_FORCED)
      report(track, core, $sformatf("before its response in cycle %0d", cycle));
  endfunction

  function automatic void step(longint cycle);
    bit fence_seen = up_valid || down_valid != '0 || open_fences > 0;

    if (!rst_n) begin
      foreach (tracks[c, i]) if (tracks[c][i] != null && !tracks[c][i].fence) abandoned++;
      clear();
      return;
    end

    // lookups of the cycles before, against the ports as they were then
    while (tb_forced::lookups.size() > 0 && tb_forced::lookups[0].cycle < cycle) begin
      if (tb_forced::lookups[0].cycle != cycle - 1)
        tb_pkg::tb_log::error($sformatf(
                              "forced-lookup check: lookup of cycle %0d reached the check in cycle %0d",
                              tb_forced::lookups[0].cycle,
                              cycle
                              ));
      charge(tb_forced::lookups.pop_front());
    end

    for (int c = 0; c < NUM_CORES; c++)
    if (req_valid[c] && req_ready[c] && req[c].op != OP_TRANSLATE) fence_seen = 1'b1;
    if (fence_seen) begin
      fence_cycles++;
      last_fence = cycle;
    end

    // responses, then acceptances ahead of handshakes, because an id is free again in its
    // acceptance cycle
    for (int c = 0; c < NUM_CORES; c++) begin
      tb_forced_track track;
      if (!resp_valid[c]) continue;
      track = tracks[c][resp[c].id];
      if (track == null) begin
        if (resp_ready[c])
          tb_pkg::tb_log::error($sformatf(
                                "forced-lookup check: core %0d answered id %0d in cycle %0d with no request of that id outstanding",
                                c,
                                resp[c].id,
                                cycle
                                ));
        continue;
      end
      if (track.valid < 0) begin
        if (track.fence) begin
          track.valid = cycle;
          open_fences--;
        end else judge(track, c, cycle);
      end
      if (resp_ready[c]) tracks[c][resp[c].id] = null;
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      tb_forced_track track;
      if (!req_valid[c] || !req_ready[c]) continue;
      if (tracks[c][req[c].id] != null)
        tb_pkg::tb_log::error($sformatf(
                              "forced-lookup check: core %0d handshook id %0d in cycle %0d while a request of that id is outstanding",
                              c,
                              req[c].id,
                              cycle
                              ));
      track = new(req[c], cycle, last_fence >= cycle - 2, fence_cycles);
      if (track.fence) open_fences++;
      tracks[c][req[c].id] = track;
    end
  endfunction

  always @(posedge clk) begin
    step(tb_forced::cycle);
    tb_forced::cycle <= tb_forced::cycle + 1;
  end

  function automatic void finish();
    int unanswered = 0;
    while (tb_forced::lookups.size() > 0) charge(tb_forced::lookups.pop_front());
    foreach (tracks[c, i]) begin
      tb_forced_track track = tracks[c][i];
      if (track == null || track.fence || track.valid >= 0) continue;
      unanswered++;
      if (!met_fence(track) && track.worst > MAX_FORCED) report(track, c, "with no response");
    end
    $display(
        "[rules] forced lookups: %0d of %0d lookups, %0d charged to several translations, %0d relookups, %0d translations answered, %0d checked without a fence or reset, %0d of them with a forced lookup, at most %0d from one miss slot and %0d in all (%0d with more than one from several slots), %0d over the limit, %0d exempt for fences, %0d abandoned at reset, %0d unanswered at the end",
        forced, lookups, shared, relookups, judged, checked, with_forced, most_one_life,
        most_forced, several_lives, over_limit, exempt, abandoned, unanswered);
  endfunction

  final finish();
endmodule

bind dkt_top tb_forced_monitor u_tb_forced_monitor (
  .clk       (clk_i),
  .rst_n     (rst_ni),
  .req_valid (core_req_valid_i),
  .req_ready (core_req_ready_o),
  .req       (core_req_i),
  .resp_valid(core_resp_valid_o),
  .resp_ready(core_resp_ready_i),
  .resp      (core_resp_o),
  .up_valid  (up_rx_valid_i),
  .down_valid(down_rx_valid_i)
);

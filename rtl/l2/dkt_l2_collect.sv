`include "dkt_assert.svh"

module dkt_l2_collect
  import dkt_pkg::*;
  import dkt_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // accepted lookups
  input logic       [NUM_CORES-1:0] accept_i,
  input l2_accept_t [NUM_CORES-1:0] accept_info_i,

  // probe results
  input logic         [ L2_BANKS-1:0] bank_valid_i,
  input l2_result_t   [ L2_BANKS-1:0] bank_result_i,
  input logic         [NUM_CORES-1:0] huge_valid_i,
  input huge_result_t [NUM_CORES-1:0] huge_result_i,

  // hits to the slices
  output logic     [NUM_CORES-1:0] resp_valid_o,
  output l2_resp_t [NUM_CORES-1:0] resp_o,

  // misses to the walk scheduler
  output logic      [MISS_LANES-1:0] miss_valid_o,
  input  logic      [MISS_LANES-1:0] miss_ready_i,
  output miss_req_t [MISS_LANES-1:0] miss_o
);

  localparam int unsigned SOURCES = L2_BANKS + 1;
  localparam int unsigned HUGE_SOURCE = L2_BANKS;

  logic [NUM_CORES-1:0][L1_SLOTS-1:0] busy_q;
  logic [NUM_CORES-1:0][L1_SLOTS-1:0][NUM_PROBES-1:0] pending_q;
  logic [NUM_CORES-1:0][L1_SLOTS-1:0] hit_q;
  l2_hit_t [NUM_CORES-1:0][L1_SLOTS-1:0] payload_q;
  miss_info_t [NUM_CORES-1:0][L1_SLOTS-1:0] info_q;
  logic [NUM_CORES-1:0][L1_SLOTS-1:0] resp_request;
  logic [NUM_CORES-1:0][L1_SLOTS-1:0] resp_grant;
  logic [NUM_CORES-1:0][L1_SLOTS-1:0] miss_request;
  logic [NUM_CORES-1:0][L1_SLOTS-1:0] miss_grant;
  l2_hit_t [NUM_CORES-1:0][L1_SLOTS-1:0] payload_now;

  if (NUM_CORES % MISS_LANES != 0) begin : g_lane_check
    $error("dkt_l2_collect needs NUM_CORES to be a multiple of MISS_LANES");
  end

  // one entry per miss slot
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    for (genvar slot = 0; slot < L1_SLOTS; slot++) begin : g_slot
      logic allocate;
      logic [SOURCES-1:0] arrive;
      logic [SOURCES-1:0] arrive_hit;
      logic [SOURCES-1:0] first_hit;
      logic [NUM_PROBES-1:0] arrived;
      logic [NUM_PROBES-1:0] pending_next;
      logic [NUM_PROBES-1:0] pending_init;
      logic new_hit;
      logic [$clog2(SOURCES)-1:0] unused_first_index;
      logic hit_now;
      l2_hit_t payload_new;

      assign allocate = accept_i[core] && accept_info_i[core].slot == SLOT_W'(slot);
      assign pending_init = accept_info_i[core].force_walk ? '0 : {1'b1, accept_info_i[core].sizes};

      for (genvar bank = 0; bank < L2_BANKS; bank++) begin : g_bank
        assign arrive[bank] = bank_valid_i[bank] && bank_result_i[bank].core == CORE_W'(core) &&
            bank_result_i[bank].slot == SLOT_W'(slot);
        assign arrive_hit[bank] = arrive[bank] && bank_result_i[bank].hit;
      end

      assign arrive[HUGE_SOURCE] = huge_valid_i[core] && huge_result_i[core].slot == SLOT_W'(slot);
      assign arrive_hit[HUGE_SOURCE] = arrive[HUGE_SOURCE] && huge_result_i[core].hit;

      always_comb begin
        arrived = '0;
        for (int bank = 0; bank < L2_BANKS; bank++) begin
          for (int size = 0; size < NUM_SIZES; size++) begin
            if (arrive[bank] && bank_result_i[bank].size == page_size_e'(size)) begin
              arrived[size] = 1'b1;
            end
          end
        end
        arrived[PROBE_1G] = arrive[HUGE_SOURCE];
      end

      assign pending_next = pending_q[core][slot] & ~arrived;

      // an earlier hit is kept, among hits of one cycle the lowest source wins
      dkt_find_first #(
        .WIDTH(SOURCES)
      ) u_first_hit (
        .req_i  (arrive_hit),
        .grant_o(first_hit),
        .index_o(unused_first_index),
        .found_o(new_hit)
      );

      always_comb begin
        payload_new = first_hit[HUGE_SOURCE] ? huge_result_i[core].payload : '0;
        for (int bank = 0; bank < L2_BANKS; bank++) begin
          payload_new |= first_hit[bank] ? bank_result_i[bank].payload : '0;
        end
      end

      assign hit_now = hit_q[core][slot] || new_hit;
      assign payload_now[core][slot] = hit_q[core][slot] ? payload_q[core][slot] : payload_new;
      assign resp_request[core][slot] = busy_q[core][slot] && pending_next == '0 && hit_now;
      assign miss_request[core][slot] = busy_q[core][slot] && pending_next == '0 && !hit_now;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          busy_q[core][slot] <= 1'b0;
          pending_q[core][slot] <= '0;
          hit_q[core][slot] <= 1'b0;
        end else if (allocate) begin
          busy_q[core][slot] <= 1'b1;
          pending_q[core][slot] <= pending_init;
          hit_q[core][slot] <= 1'b0;
        end else if (busy_q[core][slot]) begin
          busy_q[core][slot] <= !resp_grant[core][slot] && !miss_grant[core][slot];
          pending_q[core][slot] <= pending_next;
          hit_q[core][slot] <= hit_now;
        end
      end

      always_ff @(posedge clk_i) begin
        if (allocate) begin
          info_q[core][slot].vpn <= accept_info_i[core].vpn;
          info_q[core][slot].vmid_idx <= accept_info_i[core].vmid_idx;
          info_q[core][slot].ctx_idx <= accept_info_i[core].ctx_idx;
          info_q[core][slot].force_walk <= accept_info_i[core].force_walk;
        end
        if (busy_q[core][slot] && !hit_q[core][slot] && new_hit) begin
          payload_q[core][slot] <= payload_new;
        end
      end

      `DKT_ASSERT(CollectorNoOverflow, allocate |-> !busy_q[core][slot])
      `DKT_ASSERT(ArrivalExpected,
                  arrived != '0 |-> busy_q[core][slot] && (arrived & ~pending_q[core][slot]) == '0)
      `DKT_ASSERT(OneBankPerSize, $countones(arrive[L2_BANKS-1:0]) == $countones(
                  arrived[NUM_SIZES-1:0]))
      `DKT_ASSERT(AnswerOnce, !(resp_grant[core][slot] && miss_grant[core][slot]))
    end
  end

  // hits, one per slice per cycle
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_resp
    logic [SLOT_W-1:0] resp_slot;

    dkt_rr_arb #(
      .WIDTH(L1_SLOTS)
    ) u_resp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (resp_request[core]),
      .advance_i(1'b1),
      .grant_o  (resp_grant[core]),
      .index_o  (resp_slot),
      .found_o  (resp_valid_o[core])
    );

    always_comb begin
      resp_o[core].slot  = resp_slot;
      resp_o[core].data  = '0;
      resp_o[core].epoch = '0;
      for (int slot = 0; slot < L1_SLOTS; slot++) begin
        if (resp_grant[core][slot]) begin
          resp_o[core].data |= payload_now[core][slot].data;
          resp_o[core].epoch |= payload_now[core][slot].epoch;
        end
      end
    end

    `DKT_ASSERT_KNOWN(RespValidKnown, resp_valid_o[core])
    `DKT_ASSERT(RespKnown, resp_valid_o[core] |-> !$isunknown(resp_o[core]))
  end

  // misses, lane l serves the slices whose index is l modulo MISS_LANES
  for (genvar lane = 0; lane < MISS_LANES; lane++) begin : g_lane
    logic [LANE_ENTRIES-1:0] lane_request;
    logic [LANE_ENTRIES-1:0] lane_pick;
    logic [LANE_ENTRY_W-1:0] lane_index;
    logic lane_found;
    logic lane_load;
    logic miss_valid_q;
    miss_req_t miss_d;
    miss_req_t miss_q;

    for (genvar entry = 0; entry < LANE_ENTRIES; entry++) begin : g_entry
      localparam int unsigned CORE = lane + MISS_LANES * (entry / L1_SLOTS);
      localparam int unsigned SLOT = entry % L1_SLOTS;

      assign lane_request[entry] = miss_request[CORE][SLOT];
      assign miss_grant[CORE][SLOT] = lane_load && lane_pick[entry];
    end

    dkt_rr_arb #(
      .WIDTH(LANE_ENTRIES)
    ) u_lane_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (lane_request),
      .advance_i(lane_load),
      .grant_o  (lane_pick),
      .index_o  (lane_index),
      .found_o  (lane_found)
    );

    assign lane_load = lane_found && (!miss_valid_q || miss_ready_i[lane]);

    always_comb begin
      miss_d.core = CORE_W'(lane) +
          CORE_W'(MISS_LANES) * CORE_W'(lane_index[LANE_ENTRY_W-1:SLOT_W]);
      miss_d.slot = lane_index[SLOT_W-1:0];
      miss_d.vpn = info_q[miss_d.core][miss_d.slot].vpn;
      miss_d.vmid_idx = info_q[miss_d.core][miss_d.slot].vmid_idx;
      miss_d.ctx_idx = info_q[miss_d.core][miss_d.slot].ctx_idx;
      miss_d.force_walk = info_q[miss_d.core][miss_d.slot].force_walk;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        miss_valid_q <= 1'b0;
      end else if (lane_load) begin
        miss_valid_q <= 1'b1;
      end else if (miss_ready_i[lane]) begin
        miss_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lane_load) begin
        miss_q <= miss_d;
      end
    end

    assign miss_valid_o[lane] = miss_valid_q;
    assign miss_o[lane] = miss_q;

    `DKT_ASSERT(
        MissHeld,
        miss_valid_o[lane] && !miss_ready_i[lane] |=> miss_valid_o[lane] && $stable(miss_o[lane]))
    `DKT_ASSERT_KNOWN(MissValidKnown, miss_valid_o[lane])
    `DKT_ASSERT(MissKnown, miss_valid_o[lane] |-> !$isunknown(miss_o[lane]))
    `DKT_ASSERT_KNOWN(MissReadyKnown, miss_ready_i[lane])
  end

endmodule

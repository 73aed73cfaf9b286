`include "dkt_assert.svh"

module dkt_l2_probe
  import dkt_pkg::*;
  import dkt_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // fences
  input  va_probe_t va_probe_i,
  output logic      probe_ready_o,
  output logic      probe_done_o,

  // probe ring, read by the banks
  output logic      [PROBE_DEPTH-1:0] ring_valid_o,
  output l2_probe_t [PROBE_DEPTH-1:0] ring_o,

  // per-bank queues
  output logic          [L2_BANKS-1:0]                    bank_valid_o,
  output l2_probe_ref_t [L2_BANKS-1:0]                    bank_ref_o,
  input  logic          [L2_BANKS-1:0]                    bank_pop_i,
  input  logic          [L2_BANKS-1:0]                    bank_finish_i,
  input  logic          [L2_BANKS-1:0][PROBE_INDEX_W-1:0] bank_finish_index_i
);

  localparam int unsigned COUNT_W = $clog2(PROBE_DEPTH + 1);
  localparam logic [PROBE_INDEX_W-1:0] LAST = PROBE_INDEX_W'(PROBE_DEPTH - 1);
  localparam logic [COUNT_W-1:0] READY_LIMIT = COUNT_W'(PROBE_DEPTH - PROBE_LOOKAHEAD);

  logic [PROBE_DEPTH-1:0] ring_valid_q;
  l2_probe_t [PROBE_DEPTH-1:0] ring_q;
  logic [PROBE_DEPTH-1:0][L2_BANKS-1:0] pending_d;
  logic [PROBE_DEPTH-1:0][L2_BANKS-1:0] pending_q;
  logic [PROBE_INDEX_W-1:0] head_q;
  logic [PROBE_INDEX_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count_q;
  logic ready_q;
  logic push;
  logic pop;
  logic [L2_BANKS-1:0] push_banks;
  page_size_e [L2_BANKS-1:0] push_size;
  logic [L2_BANKS-1:0] fifo_ready;

  assign push = va_probe_i.valid;
  assign pop  = ring_valid_q[head_q] && pending_q[head_q] == '0;

  // the three sizes of one page land in three different banks
  always_comb begin
    push_banks = '0;
    push_size  = '{default: SIZE_4K};
    for (int size = 0; size < NUM_SIZES; size++) begin
      push_banks[l2_place(va_probe_i.vpn, page_size_e'(size)).bank] = 1'b1;
      push_size[l2_place(va_probe_i.vpn, page_size_e'(size)).bank]  = page_size_e'(size);
    end
  end

  // completion bits
  always_comb begin
    pending_d = pending_q;
    for (int bank = 0; bank < L2_BANKS; bank++) begin
      if (bank_finish_i[bank]) begin
        pending_d[bank_finish_index_i[bank]][bank] = 1'b0;
      end
    end
    if (push) begin
      pending_d[tail_q] = push_banks;
    end
  end

  assign count_d = count_q + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
      ring_valid_q <= '0;
    end else begin
      pending_q <= pending_d;
      count_q   <= count_d;
      ready_q   <= count_d <= READY_LIMIT;
      if (pop) begin
        ring_valid_q[head_q] <= 1'b0;
        head_q <= head_q == LAST ? '0 : head_q + 1'b1;
      end
      if (push) begin
        ring_valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q == LAST ? '0 : tail_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      ring_q[tail_q].vpn <= va_probe_i.vpn;
      ring_q[tail_q].vmid_mask <= va_probe_i.vmid_mask;
      ring_q[tail_q].ctx_mask <= va_probe_i.ctx_mask;
      ring_q[tail_q].with_global <= va_probe_i.with_global;
    end
  end

  for (genvar bank = 0; bank < L2_BANKS; bank++) begin : g_queue
    l2_probe_ref_t push_ref;
    logic [COUNT_W-1:0] queue_count;

    assign push_ref.index = tail_q;
    assign push_ref.size  = push_size[bank];

    dkt_fifo #(
      .WIDTH($bits(l2_probe_ref_t)),
      .DEPTH(PROBE_DEPTH)
    ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push && push_banks[bank]),
      .in_ready_o (fifo_ready[bank]),
      .in_data_i  (push_ref),
      .out_valid_o(bank_valid_o[bank]),
      .out_ready_i(bank_pop_i[bank]),
      .out_data_o (bank_ref_o[bank]),
      .count_o    (queue_count)
    );

    `DKT_ASSERT(QueueHasRoom, push && push_banks[bank] |-> fifo_ready[bank])
    `DKT_ASSERT(QueueWithinRing, queue_count <= count_q)
    `DKT_ASSERT(FinishPending, bank_finish_i[bank] |-> pending_q[bank_finish_index_i[bank]][bank])
  end

  assign ring_valid_o = ring_valid_q;
  assign ring_o = ring_q;
  assign probe_ready_o = ready_q;
  assign probe_done_o = pop;

  `DKT_ASSERT(ProbeNotDropped, push |-> count_q != COUNT_W'(PROBE_DEPTH))
  `DKT_ASSERT(ThreeBanksPerProbe, push |-> $countones(push_banks) == NUM_SIZES)
  `DKT_ASSERT_KNOWN(ReadyKnown, probe_ready_o)
  `DKT_ASSERT_KNOWN(DoneKnown, probe_done_o)

endmodule

`include "dkt_assert.svh"

module dkt_gtlb_probe
  import dkt_pkg::*;
  import dkt_gtlb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic alive_i,

  input  gpa_probe_t                    probe_i,
  input  g_sizes_t   [VMID_ENTRIES-1:0] g_sizes_i,
  output logic                          ready_o,
  output logic                          done_o,

  // set reads of the oldest probe
  output logic                         read_valid_o,
  output gtlb_set_t                    read_set_o,
  input  logic                         read_taken_i,
  output logic      [      GPPN_W-1:0] head_gppn_o,
  output logic      [VMID_ENTRIES-1:0] head_vmids_o,

  // vmids of every queued probe, and fills that a queued or arriving probe covers
  output logic [ VMID_ENTRIES-1:0]                 hold_o,
  input  logic [PROBE_QUERIES-1:0][VMID_IDX_W-1:0] query_vmid_i,
  input  logic [PROBE_QUERIES-1:0][    GPPN_W-1:0] query_gppn_i,
  input  logic [PROBE_QUERIES-1:0][    GPPN_W-1:0] query_mask_i,
  output logic [PROBE_QUERIES-1:0]                 query_covered_o
);

  localparam int unsigned PTR_W = $clog2(PROBE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(PROBE_DEPTH + 1);

  logic [PROBE_DEPTH-1:0] valid_q;
  logic [PROBE_DEPTH-1:0][GPPN_W-1:0] gppn_q;
  logic [PROBE_DEPTH-1:0][VMID_ENTRIES-1:0] vmids_q;
  size_mask_t [PROBE_DEPTH-1:0] left_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic done_q;

  logic push;
  logic pop;
  size_mask_t arrival_sizes;
  size_mask_t head_left;
  size_mask_t head_first;
  logic [NUM_G_SIZES-1:0] unused_first_grant;
  logic [1:0] head_size;
  logic head_found;
  logic [VMID_ENTRIES-1:0][NUM_G_SIZES-1:0] sizes_masked;
  logic [NUM_G_SIZES-1:0][VMID_ENTRIES-1:0] sizes_by_size;

  // the queue pointers wrap, and ready keeps room for the probes already promised
  if (PROBE_DEPTH != 1 << PTR_W || PROBE_DEPTH <= PROBE_LOOKAHEAD) begin : g_depth_check
    $error("dkt_gtlb_probe needs a power-of-two PROBE_DEPTH above PROBE_LOOKAHEAD");
  end

  // sizes held by any fenced vmid, taken at arrival
  always_comb begin
    for (int vmid = 0; vmid < VMID_ENTRIES; vmid++) begin
      sizes_masked[vmid] = probe_i.vmid_mask[vmid] ? g_sizes_i[vmid] : '0;
      for (int size = 0; size < NUM_G_SIZES; size++) begin
        sizes_by_size[size][vmid] = sizes_masked[vmid][size];
      end
    end
  end

  for (genvar size = 0; size < NUM_G_SIZES; size++) begin : g_union
    dkt_any_match #(
      .WIDTH(VMID_ENTRIES)
    ) u_any (
      .in_i (sizes_by_size[size]),
      .any_o(arrival_sizes[size])
    );
  end

  // oldest probe reads one size per granted cycle
  assign head_left = left_q[head_q];

  dkt_find_first #(
    .WIDTH(NUM_G_SIZES)
  ) u_first (
    .req_i  (head_left),
    .grant_o(unused_first_grant),
    .index_o(head_size),
    .found_o(head_found)
  );

  assign head_first = size_mask_t'(1) << head_size;
  assign read_valid_o = valid_q[head_q] && head_found;
  assign read_set_o = gtlb_set_of(gppn_q[head_q], head_size);
  assign head_gppn_o = gppn_q[head_q];
  assign head_vmids_o = vmids_q[head_q];

  // The last read of a probe is compared in the cycle after it left, and by then left is
  // empty, so the probe retires at the edge where its last clear lands.
  assign pop = valid_q[head_q] && head_left == '0;
  assign push = probe_i.valid && alive_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      left_q  <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q  <= pop;
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);

      if (read_taken_i) begin
        left_q[head_q] <= head_left & ~head_first;
      end

      if (pop) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end

      if (push) begin
        valid_q[tail_q] <= 1'b1;
        left_q[tail_q] <= arrival_sizes;
        tail_q <= tail_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      gppn_q[tail_q]  <= probe_i.gppn;
      vmids_q[tail_q] <= probe_i.vmid_mask;
    end
  end

  assign ready_o = alive_i && count_q <= COUNT_W'(PROBE_DEPTH - PROBE_LOOKAHEAD - 1);
  assign done_o  = done_q;

  // fenced vmids and covered fills
  always_comb begin
    hold_o = '0;
    for (int index = 0; index < PROBE_DEPTH; index++) begin
      hold_o |= valid_q[index] ? vmids_q[index] : '0;
    end

    for (int query = 0; query < PROBE_QUERIES; query++) begin
      query_covered_o[query] = push && probe_i.vmid_mask[query_vmid_i[query]]
                            && ((probe_i.gppn ^ query_gppn_i[query]) & query_mask_i[query]) == '0;
      for (int index = 0; index < PROBE_DEPTH; index++) begin
        query_covered_o[query] |= valid_q[index] && vmids_q[index][query_vmid_i[query]]
            && ((gppn_q[index] ^ query_gppn_i[query]) & query_mask_i[query]) == '0;
      end
    end
  end

  `DKT_ASSERT(NoOverflow, !push || count_q != COUNT_W'(PROBE_DEPTH) || pop)
  `DKT_ASSERT(CountMatches, count_q == COUNT_W'($countones(valid_q)))
  `DKT_ASSERT(ReadOnlyWhenValid, !read_taken_i || read_valid_o)
  `DKT_ASSERT(ProbeOnlyWhenPromised, !probe_i.valid || $past(ready_o, PROBE_LOOKAHEAD))
  `DKT_ASSERT_KNOWN(ProbeValidKnown, probe_i.valid)
  `DKT_ASSERT(ProbeKnown, !probe_i.valid || !$isunknown(probe_i))

endmodule

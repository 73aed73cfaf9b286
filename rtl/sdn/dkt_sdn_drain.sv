`include "dkt_assert.svh"

module dkt_sdn_drain
  import dkt_pkg::*;
#(
  parameter  int unsigned OWNER_W = 8,
  localparam int unsigned INDEX_W = $clog2(DRAIN_DEPTH),
  localparam int unsigned COUNT_W = $clog2(DRAIN_DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // applied fence, drain raised in the same cycle
  input  logic               alloc_i,
  input  logic [OWNER_W-1:0] alloc_owner_i,
  input  logic               alloc_probe_i,
  output logic [INDEX_W-1:0] alloc_index_o,
  output logic [COUNT_W-1:0] count_o,

  // progress
  input logic [DRAIN_DEPTH-1:0] probe_done_i,
  input logic [  NUM_CORES-1:0] drain_done_i,

  // one completed fence per cycle
  output logic               report_o,
  output logic [OWNER_W-1:0] report_owner_o
);

  localparam int unsigned PTR_W = INDEX_W + 1;

  logic [DRAIN_DEPTH-1:0][OWNER_W-1:0] owner_q;
  logic [DRAIN_DEPTH-1:0] valid_q;
  logic [DRAIN_DEPTH-1:0] probe_wait_q;
  logic [DRAIN_DEPTH-1:0] reported_q;
  logic [DRAIN_DEPTH-1:0][NUM_CORES-1:0] drained_q;
  logic [NUM_CORES-1:0][PTR_W-1:0] slice_q;
  logic [PTR_W-1:0] write_q;
  logic [PTR_W-1:0] head_q;
  logic [DRAIN_DEPTH-1:0] complete;
  logic [DRAIN_DEPTH-1:0] report_grant;
  logic [INDEX_W-1:0] report_index;
  logic [INDEX_W-1:0] head_index;
  logic retire;

  assign alloc_index_o = write_q[INDEX_W-1:0];
  assign count_o = COUNT_W'(write_q - head_q);

  // an entry completes when every slice has drained it and its probes are done
  for (genvar entry = 0; entry < DRAIN_DEPTH; entry++) begin : g_entry
    logic all_parts;
    dkt_all_done #(
      .WIDTH(NUM_CORES + 1)
    ) u_done (
      .in_i  ({!probe_wait_q[entry], drained_q[entry]}),
      .done_o(all_parts)
    );
    assign complete[entry] = valid_q[entry] && !reported_q[entry] && all_parts;
  end

  dkt_rr_arb #(
    .WIDTH(DRAIN_DEPTH)
  ) u_report (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (complete),
    .advance_i(report_o),
    .grant_o  (report_grant),
    .index_o  (report_index),
    .found_o  (report_o)
  );

  assign report_owner_o = owner_q[report_index];

  // in-order retire of reported entries
  assign head_index = head_q[INDEX_W-1:0];
  assign retire = head_q != write_q && reported_q[head_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q      <= '0;
      valid_q      <= '0;
      probe_wait_q <= '0;
      reported_q   <= '0;
      drained_q    <= '0;
      slice_q      <= '0;
      write_q      <= '0;
      head_q       <= '0;
    end else begin
      probe_wait_q <= probe_wait_q & ~probe_done_i;
      reported_q   <= reported_q | report_grant;
      for (int slice = 0; slice < NUM_CORES; slice++) begin
        if (drain_done_i[slice]) begin
          drained_q[slice_q[slice][INDEX_W-1:0]][slice] <= 1'b1;
          slice_q[slice] <= slice_q[slice] + 1'b1;
        end
      end
      if (retire) begin
        valid_q[head_index] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (alloc_i) begin
        owner_q[alloc_index_o]      <= alloc_owner_i;
        valid_q[alloc_index_o]      <= 1'b1;
        probe_wait_q[alloc_index_o] <= alloc_probe_i;
        reported_q[alloc_index_o]   <= 1'b0;
        drained_q[alloc_index_o]    <= '0;
        write_q                     <= write_q + 1'b1;
      end
    end
  end

  // An entry reports only once every slice has reported as many drains as there were fences
  // applied up to and including its own.
`ifndef SYNTHESIS
  logic [31:0] allocs_q;
  logic [DRAIN_DEPTH-1:0][31:0] alloc_number_q;
  logic [NUM_CORES-1:0][31:0] slice_drains_q;
  logic early_report;

  always_comb begin
    early_report = 1'b0;
    for (int slice = 0; slice < NUM_CORES; slice++) begin
      early_report |= report_o && slice_drains_q[slice] <= alloc_number_q[report_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocs_q <= '0;
      alloc_number_q <= '0;
      slice_drains_q <= '0;
    end else begin
      allocs_q <= allocs_q + 32'(alloc_i);
      if (alloc_i) begin
        alloc_number_q[alloc_index_o] <= allocs_q;
      end
      for (int slice = 0; slice < NUM_CORES; slice++) begin
        slice_drains_q[slice] <= slice_drains_q[slice] + 32'(drain_done_i[slice]);
      end
    end
  end

  `DKT_ASSERT(ReportAfterEverySlice, !early_report)
`endif

  for (genvar slice = 0; slice < NUM_CORES; slice++) begin : g_check
    `DKT_ASSERT(DrainDoneOutstanding, !drain_done_i[slice] || slice_q[slice] != write_q)
  end
  `DKT_ASSERT(AllocHasRoom, !alloc_i || 32'(count_o) < DRAIN_DEPTH)
  `DKT_ASSERT(ProbeDoneWaited, (probe_done_i & ~(probe_wait_q & valid_q)) == '0)
  `DKT_ASSERT_KNOWN(DrainDoneKnown, drain_done_i)

endmodule

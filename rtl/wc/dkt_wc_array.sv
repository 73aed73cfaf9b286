`include "dkt_assert.svh"

module dkt_wc_array
  import dkt_pkg::*;
  import dkt_wc_pkg::*;
#(
  parameter int unsigned ENTRIES = 32,
  parameter type         entry_t = vswc_entry_t
) (
  input logic clk_i,
  input logic rst_ni,

  // stored entries, decoded by the owner, whose entry_t has a table_ppn field
  output logic   [ENTRIES-1:0] valid_o,
  output entry_t [ENTRIES-1:0] entry_o,

  // search: matching entries by level, deepest level wins
  input  logic [WC_LEVELS-1:0][ENTRIES-1:0] level_match_i,
  output logic                              hit_o,
  output logic [          1:0]              hit_level_o,
  output logic [    PPN_W-1:0]              hit_table_ppn_o,

  // kills and probes end entries at this edge
  input logic [ENTRIES-1:0] clear_i,

  // fill that passed its epoch and fence checks, and the valid entries of its key
  input logic                 fill_write_i,
  input entry_t               fill_entry_i,
  input logic   [ENTRIES-1:0] same_key_i
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic [ENTRIES-1:0] valid_d;
  logic [ENTRIES-1:0] valid_q;
  entry_t [ENTRIES-1:0] entry_q;

  logic [WC_LEVELS-1:0] level_any;
  logic [WC_LEVELS-1:0] level_grant;
  logic [ENTRIES-1:0] selected;

  logic [ENTRIES-1:0] unused_same_grant;
  logic [INDEX_W-1:0] same_index;
  logic same_found;
  logic [ENTRIES-1:0] unused_free_grant;
  logic [INDEX_W-1:0] free_index;
  logic free_found;
  logic [INDEX_W-1:0] victim_q;
  logic [INDEX_W-1:0] fill_index;

  // the rotating victim wraps entry numbers
  if (ENTRIES < 2 || ENTRIES != 1 << INDEX_W) begin : g_entries_check
    $error("dkt_wc_array needs a power-of-two ENTRIES of at least 2");
  end

  assign valid_o = valid_q;
  assign entry_o = entry_q;

  // deepest level first
  for (genvar level = 0; level < WC_LEVELS; level++) begin : g_level_any
    dkt_any_match #(
      .WIDTH(ENTRIES)
    ) u_any (
      .in_i (level_match_i[level]),
      .any_o(level_any[level])
    );
  end

  dkt_find_first #(
    .WIDTH(WC_LEVELS)
  ) u_deepest (
    .req_i  (level_any),
    .grant_o(level_grant),
    .index_o(hit_level_o),
    .found_o(hit_o)
  );

  always_comb begin
    selected = '0;
    hit_table_ppn_o = '0;
    for (int level = 0; level < WC_LEVELS; level++) begin
      selected |= level_grant[level] ? level_match_i[level] : '0;
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      hit_table_ppn_o |= selected[entry] ? entry_q[entry].table_ppn : '0;
    end
  end

  // fill placement: the same key, then a free entry, then the rotating victim
  dkt_find_first #(
    .WIDTH(ENTRIES)
  ) u_same (
    .req_i  (same_key_i),
    .grant_o(unused_same_grant),
    .index_o(same_index),
    .found_o(same_found)
  );

  dkt_find_first #(
    .WIDTH(ENTRIES)
  ) u_free (
    .req_i  (~valid_q),
    .grant_o(unused_free_grant),
    .index_o(free_index),
    .found_o(free_found)
  );

  assign fill_index = same_found ? same_index : free_found ? free_index : victim_q;

  always_comb begin
    valid_d = valid_q & ~clear_i;
    if (fill_write_i) begin
      valid_d[fill_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      valid_q <= valid_d;
      if (fill_write_i && !same_found && !free_found) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_write_i) begin
      entry_q[fill_index] <= fill_entry_i;
    end
  end

  for (genvar level = 0; level < WC_LEVELS; level++) begin : g_one_hit
    `DKT_ASSERT_ONEHOT0(OneHitPerLevel, level_match_i[level])
    `DKT_ASSERT(MatchOnlyValid, (level_match_i[level] & ~valid_q) == '0)
  end

  `DKT_ASSERT_ONEHOT0(OneEntryPerKey, same_key_i)
  `DKT_ASSERT(SameKeyOnlyValid, (same_key_i & ~valid_q) == '0)
  `DKT_ASSERT_KNOWN(FillWriteKnown, fill_write_i)

endmodule

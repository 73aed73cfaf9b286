`ifndef DKT_ASSERT_SVH
`define DKT_ASSERT_SVH

// every macro ends with its own semicolon, and all but DKT_ASSERT_COMB need clk_i and rst_ni
`ifndef SYNTHESIS

`define DKT_ASSERT(NAME, PROP) \
  NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) (PROP)) \
    else $error("assertion %s failed", `"NAME`");

`define DKT_ASSUME(NAME, PROP) \
  NAME: assume property (@(posedge clk_i) disable iff (!rst_ni) (PROP)) \
    else $error("assumption %s failed", `"NAME`");

`define DKT_COVER(NAME, PROP) \
  NAME: cover property (@(posedge clk_i) disable iff (!rst_ni) (PROP));

`define DKT_ASSERT_KNOWN(NAME, SIG) \
  `DKT_ASSERT(NAME, !$isunknown(SIG))

`define DKT_ASSERT_ONEHOT0(NAME, SIG) \
  `DKT_ASSERT(NAME, $onehot0(SIG))

// for modules without a clock, checked once the values of a time step have settled
`define DKT_ASSERT_COMB(NAME, PROP) \
  NAME: assert final (PROP) \
    else $error("assertion %s failed", `"NAME`");

`else

`define DKT_ASSERT(NAME, PROP)
`define DKT_ASSUME(NAME, PROP)
`define DKT_COVER(NAME, PROP)
`define DKT_ASSERT_KNOWN(NAME, SIG)
`define DKT_ASSERT_ONEHOT0(NAME, SIG)
`define DKT_ASSERT_COMB(NAME, PROP)

`endif

// Logic that only assertions read stays out of synthesis. The formal proofs read it by name
// and define SYNTHESIS as well, so FORMAL keeps it.
`ifndef SYNTHESIS
`define DKT_ASSERT_LOGIC
`elsif FORMAL
`define DKT_ASSERT_LOGIC
`endif

`endif

// The UDP tables of the PDK flops update with blocking assignments in Verilator 5.052, so a flop
// can take the value that its driving flop takes on the same edge. These models replace them in
// the Verilator build of the netlist, with the names and ports of the ASAP7 cells.

// plain flops, by clock edge and output
`define DKT_GATE_FLOP(cell, clock_edge, out, value) \
module cell ( \
  output logic out, \
  input  logic D, \
  input  logic CLK \
); \
  always_ff @(clock_edge CLK) out <= value; \
endmodule

// rising edge
`DKT_GATE_FLOP(DFFHQNx1_ASAP7_75t_R, posedge, QN, ~D)
`DKT_GATE_FLOP(DFFHQNx2_ASAP7_75t_R, posedge, QN, ~D)
`DKT_GATE_FLOP(DFFHQNx3_ASAP7_75t_R, posedge, QN, ~D)
`DKT_GATE_FLOP(DFFHQx4_ASAP7_75t_R, posedge, Q, D)

// falling edge
`DKT_GATE_FLOP(DFFLQNx1_ASAP7_75t_R, negedge, QN, ~D)
`DKT_GATE_FLOP(DFFLQNx2_ASAP7_75t_R, negedge, QN, ~D)
`DKT_GATE_FLOP(DFFLQNx3_ASAP7_75t_R, negedge, QN, ~D)
`DKT_GATE_FLOP(DFFLQx4_ASAP7_75t_R, negedge, Q, D)

`undef DKT_GATE_FLOP

// asynchronous set and reset
module DFFASRHQNx1_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic RESETN,
  input  logic SETN,
  input  logic CLK
);
  logic reset_only;

  // Set wins while both are low. Releasing SETN with RESETN still low must reset the flop as
  // the PDK table does, so the reset event is the rise of reset_only and not the fall of RESETN.
  assign reset_only = SETN & ~RESETN;

  always_ff @(posedge CLK or negedge SETN or posedge reset_only) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule

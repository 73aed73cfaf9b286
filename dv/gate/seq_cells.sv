// The UDP tables of the PDK flops update with blocking assignments in Verilator 5.052, so a flop
// can take the value that its driving flop takes on the same edge. These models replace them in
// the Verilator build of the netlist, with the names and ports of the ASAP7 cells.

// rising edge
module DFFHQNx1_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
  output logic Q,
  input  logic D,
  input  logic CLK
);
  always_ff @(posedge CLK) Q <= D;
endmodule

// falling edge
module DFFLQNx1_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic CLK
);
  always_ff @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic CLK
);
  always_ff @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic CLK
);
  always_ff @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
  output logic Q,
  input  logic D,
  input  logic CLK
);
  always_ff @(negedge CLK) Q <= D;
endmodule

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

module dkt_l2_ram_port
  import dkt_l2_pkg::*;
(
  input  logic    read_i,
  input  logic    write_i,
  input  l2_set_t lookup_set_i,
  input  l2_set_t other_set_i,
  output logic    enable_o,
  output l2_set_t set_o
);

  // Synthesis keeps each instance as a module of its own, so every way ram has its own drivers.
  assign enable_o = read_i || write_i;
  assign set_o = lookup_set_i | other_set_i;

endmodule

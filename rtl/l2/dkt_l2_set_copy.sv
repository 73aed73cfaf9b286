module dkt_l2_set_copy
  import dkt_l2_pkg::*;
(
  input  l2_set_t lookup_set_i,
  input  l2_set_t other_set_i,
  output l2_set_t set_o
);

  // Synthesis keeps every instance of this module apart, so each way ram has its own driver.
  assign set_o = lookup_set_i | other_set_i;

endmodule

package dkt_scrub_pkg;

  typedef enum logic [1:0] {
    SWEEP_IDLE  = 2'd0,
    SWEEP_START = 2'd1,
    SWEEP_SCAN  = 2'd2,
    SWEEP_DRAIN = 2'd3
  } sweep_state_e;

endpackage

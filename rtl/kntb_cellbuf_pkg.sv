package kntb_cellbuf_pkg;

  // credit accounting counters, signed so that stale stages can go below zero
  localparam int unsigned COUNT_W = 12;
  typedef logic signed [COUNT_W-1:0] count_t;

endpackage

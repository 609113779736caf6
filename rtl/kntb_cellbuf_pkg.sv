package kntb_cellbuf_pkg;

  // credit accounting counters, signed so that stale stages can go below zero
  localparam int unsigned COUNT_W = 12;
  typedef logic signed [COUNT_W-1:0] count_t;

  // descriptor frees per cycle: one per client and one from the buffer itself
  localparam int unsigned FREE_SOURCES = kntb_pkg::NUM_PORTS + 1;
  localparam int unsigned INTERNAL_FREE = kntb_pkg::NUM_PORTS;

  // descriptors kept for completions that the bridge builds itself
  localparam int unsigned SYNTH_DESCS = 16;

  // what a descriptor is charged to until it is freed
  typedef enum logic [1:0] {
    CHARGE_CLASS = 2'd0,
    CHARGE_SPLIT = 2'd1,
    CHARGE_SYNTH = 2'd2
  } charge_e;

endpackage

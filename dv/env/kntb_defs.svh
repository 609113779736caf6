// host view of the bars
localparam longint unsigned HOST_BAR0_BASE = 64'h0000_0000_F000_0000;
localparam longint unsigned HOST_BAR2_BASE = 64'h0000_0040_0000_0000;
localparam longint unsigned HOST_BAR4_BASE = 64'h0000_0080_0000_0000;

typedef enum int {
  BAR_NONE = -1,
  BAR_0 = 0,
  BAR_2 = 2,
  BAR_4 = 4
} kntb_bar_e;

localparam int unsigned PAGE_BYTES = 4096;
localparam int unsigned FIXED_LATENCY_1US5 = 862;

function automatic longint unsigned bar_base(kntb_bar_e bar);
  case (bar)
    BAR_0: return HOST_BAR0_BASE;
    BAR_2: return HOST_BAR2_BASE;
    BAR_4: return HOST_BAR4_BASE;
    default: return 64'h0000_00C0_0000_0000;
  endcase
endfunction

function automatic kntb_bar_hit_t bar_hit_of(kntb_bar_e bar);
  kntb_bar_hit_t hit;
  hit = '0;
  case (bar)
    BAR_0: hit.bar0 = 1'b1;
    BAR_2: hit.bar2 = 1'b1;
    BAR_4: hit.bar4 = 1'b1;
    default: hit = '0;
  endcase
  return hit;
endfunction

// fill of host memory that was never written
function automatic byte unsigned memory_fill(int port, longint unsigned addr);
  longint unsigned mixed;
  mixed = addr * 64'h9E37_79B9_7F4A_7C15 + longint'(port) * 64'hC2B2_AE3D_27D4_EB4F;
  return mixed[47:40];
endfunction

function automatic int unsigned rcb_bytes(kntb_port_cfg_t cfg);
  return cfg.rcb_128 ? 128 : 64;
endfunction

typedef enum int {
  EVENT_LINK_DOWN,
  EVENT_HOT_RESET,
  EVENT_FLR
} kntb_port_event_e;

localparam int unsigned CONTAINMENT_CYCLES = 2048;

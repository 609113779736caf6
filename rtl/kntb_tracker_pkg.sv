package kntb_tracker_pkg;
  import kntb_pkg::*;

  localparam int unsigned TRK_AGE_W = 2;
  localparam logic [TRK_AGE_W-1:0] TRK_AGE_LIMIT = 2'd3;
  localparam logic [TRK_GEN_W-1:0] TRK_GEN_FIRST = 2'b01;
  localparam int unsigned TRK_HELD_W = 7;
  localparam int unsigned TRK_RESERVE_W = 7;
  localparam int unsigned TRK_TICK_W = TIMEOUT_W - 2;
  localparam int unsigned TRK_OP_CREDITS = 4;
  localparam int unsigned TRK_JOB_DEPTH = 8;
  // sub-requests of one read in flight at once, 32 for 4 KB at a 128-byte Max Read Request Size
  localparam int unsigned TRK_LIVE_W = 6;
  // held first entries whose reads ended and that wait for the free FIFO, a power of two
  localparam int unsigned TRK_RETURN_DEPTH = 8;
  // built-completion descriptors of the buffer, a share per peer requester and the rest shared
  localparam int unsigned TRK_SYNTH_DESCS = 16;
  localparam int unsigned TRK_SYNTH_OWN = 2;
  localparam int unsigned TRK_SYNTH_W = $clog2(TRK_SYNTH_DESCS + 1);
  // cycles without room after which a walk stops waiting for a requester, and after which the
  // answers owed to it are given up
  localparam int unsigned TRK_ROOM_WAIT = 1024;
  localparam int unsigned TRK_ROOM_HOLD = 65536;

  typedef enum logic [1:0] {
    TRK_FREE       = 2'd0,
    TRK_ACTIVE     = 2'd1,
    TRK_QUARANTINE = 2'd2,
    TRK_RETAIN     = 2'd3
  } kntb_trk_state_e;

  // dynamic part of a tracker entry, held in flops
  typedef struct packed {
    kntb_trk_state_e state;
    logic [TRK_GEN_W-1:0] generation;
    kntb_port_t source;
    logic [BC_W-1:0] remaining;
    logic [TRK_AGE_W-1:0] age;
    logic head;
    logic chain_last;
    logic errored;
    logic crossed;
    logic has_successor;
    logic [TRK_W-1:0] successor;
    logic [TRK_HELD_W-1:0] held;
    logic [TRK_RESERVE_W-1:0] reserve_left;
  } kntb_trk_status_t;

  // static part of a tracker entry, in the register file
  typedef struct packed {
    logic [ID_W-1:0] requester_id;
    logic [TAG_W-1:0] tag;
    logic [LA_W-1:0] start_lower_addr;
    logic [LA_W-1:0] end_lower_addr;
    logic [BC_W-1:0] bytes_after;
    kntb_attr_t attr;
    logic [TC_W-1:0] tc;
    logic [TRK_W-1:0] first;
  } kntb_trk_static_t;

  typedef enum logic [1:0] {
    JOB_SPLICE = 2'd0,
    JOB_END    = 2'd1
  } kntb_trk_job_e;

  typedef struct packed {
    kntb_trk_job_e kind;
    logic [TRK_W-1:0] entry;
    logic [TRK_GEN_W-1:0] generation;
  } kntb_trk_job_t;

  typedef enum logic [3:0] {
    ENG_IDLE         = 4'd0,
    ENG_SPLICE       = 4'd1,
    ENG_END          = 4'd2,
    ENG_SWEEP        = 4'd3,
    ENG_TIMEOUT_READ = 4'd4,
    ENG_TIMEOUT      = 4'd5,
    ENG_PURGE        = 4'd6,
    ENG_PURGE_LINK   = 4'd7,
    ENG_PURGE_READ   = 4'd8,
    ENG_PURGE_SYNTH  = 4'd9,
    ENG_PURGE_OPEN   = 4'd10
  } kntb_trk_engine_e;

  // 01, 10, 11, 01: a 10-bit tag never carries 00 above its index
  function automatic logic [TRK_GEN_W-1:0] trk_next_generation(
      input logic [TRK_GEN_W-1:0] generation);
    case (generation)
      2'b01:   return 2'b10;
      2'b10:   return 2'b11;
      default: return 2'b01;
    endcase
  endfunction

  // bytes a completion can carry from its first enabled byte to the end of its payload
  function automatic logic [BC_W-1:0] trk_payload_span(input logic [LEN_W-1:0] length,
                                                       input logic [1:0] lower_addr_byte);
    logic [BC_W-1:0] bytes;
    bytes = BC_W'({length_dws(length), 2'b00});
    return bytes - BC_W'(lower_addr_byte);
  endfunction

  // cells of the split-read pool that a later sub-request takes, and those a held piece uses
  function automatic logic [TRK_RESERVE_W-1:0] trk_reserve_cells(input logic [BC_W-1:0] bytes);
    return TRK_RESERVE_W'((bytes + BC_W'(BEAT_BYTES - 1)) >> $clog2(BEAT_BYTES));
  endfunction

  function automatic logic [TRK_RESERVE_W-1:0] trk_piece_cells(input kntb_tlp_type_e tlp_type,
                                                               input logic [LEN_W-1:0] length);
    if (tlp_type != TLP_CPLD) return '0;
    return TRK_RESERVE_W'((length_dws(length) + (LEN_W + 1)'(BEAT_DWS - 1)) >> $clog2(BEAT_DWS));
  endfunction

  // A CplD that is not the last of its sub-request and ends off the completer's own boundary
  function automatic logic trk_off_boundary(input kntb_tlp_type_e tlp_type,
                                            input kntb_cpl_status_e cpl_status,
                                            input logic [LEN_W-1:0] length,
                                            input logic [LA_W-1:0] lower_addr,
                                            input logic [BC_W-1:0] byte_count,
                                            input logic rcb_128);
    logic [BC_W-1:0] span;
    logic [LA_W-1:0] end_block;
    logic off;
    span = trk_payload_span(length, lower_addr[1:0]);
    end_block = lower_addr + span[LA_W-1:0];
    off = rcb_128 ? end_block != '0 : end_block[LA_W-2:0] != '0;
    return tlp_type == TLP_CPLD && cpl_status == CPL_SC && byte_count > span && off;
  endfunction

  // Header logged for a timeout. The egress holds the queued bytes after the requester's last
  // read completion boundary, and its error completion starts at that boundary, or at the start
  // of the read when no boundary has been reached.
  function automatic logic [LA_W+BC_W-1:0] trk_timeout_log(input logic [BC_W-1:0] not_queued,
                                                           input logic [LA_W-1:0] queued_end,
                                                           input logic [LA_W-1:0] start,
                                                           input logic crossed,
                                                           input logic rcb_128);
    logic [LA_W-1:0] block_mask;
    logic [LA_W-1:0] held;
    block_mask = rcb_128 ? LA_W'(127) : LA_W'(63);
    held = crossed ? (queued_end & block_mask) : (queued_end - start);
    return {queued_end - held, not_queued + BC_W'(held)};
  endfunction

endpackage

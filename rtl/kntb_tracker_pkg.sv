package kntb_tracker_pkg;
  import kntb_pkg::*;

  localparam int unsigned TRK_AGE_W = 2;
  localparam logic [TRK_GEN_W-1:0] TRK_GEN_FIRST = 2'b01;

  typedef enum logic [1:0] {
    TRK_FREE       = 2'd0,
    TRK_ACTIVE     = 2'd1,
    TRK_QUARANTINE = 2'd2
  } kntb_trk_state_e;

  // dynamic part of a tracker entry, held in flops
  typedef struct packed {
    kntb_trk_state_e state;
    logic [TRK_GEN_W-1:0] generation;
    kntb_port_t source;
    logic [BC_W-1:0] remaining;
    logic [TRK_AGE_W-1:0] age;
    logic has_successor;
    logic [TRK_W-1:0] successor;
  } kntb_trk_status_t;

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

endpackage

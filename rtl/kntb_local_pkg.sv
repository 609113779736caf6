package kntb_local_pkg;
  import kntb_pkg::*;

  localparam int unsigned LOCAL_INFLIGHT = 8;
  localparam int unsigned LOCAL_INFLIGHT_W = $clog2(LOCAL_INFLIGHT + 1);

  // per-request fields of the completion, fixed when the descriptor returns
  typedef struct packed {
    logic [ID_W-1:0] requester_id;
    logic [TAG_W-1:0] tag;
    logic [LEN_W-1:0] length;
    kntb_attr_t attr;
    logic [TC_W-1:0] tc;
    kntb_cpl_status_e status;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
  } kntb_local_cpl_t;

  typedef struct packed {
    kntb_desc_idx_t   desc_idx;
    kntb_local_kind_e kind;
    kntb_bar0_req_t   bar0;
    kntb_local_cpl_t  cpl;
  } kntb_local_req_t;

  typedef struct packed {
    kntb_desc_idx_t desc_idx;
    logic read;
    kntb_local_cpl_t cpl;
  } kntb_local_pending_t;

  typedef struct packed {
    kntb_desc_idx_t desc_idx;
    kntb_internal_tlp_t tlp;
  } kntb_local_out_t;

  function automatic logic [1:0] first_byte_offset(input logic [BE_W-1:0] first_be);
    casez (first_be)
      4'b???1: return 2'd0;
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] last_byte_skip(input logic [BE_W-1:0] last_be);
    casez (last_be)
      4'b1???: return 2'd0;
      4'b01??: return 2'd1;
      4'b001?: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // byte count of a memory read completion carrying the whole request
  function automatic logic [BC_W-1:0] read_byte_count(input logic [LEN_W-1:0] length,
                                                      input logic [BE_W-1:0] first_be,
                                                      input logic [BE_W-1:0] last_be);
    logic [BC_W-1:0] bytes;
    if (length == LEN_W'(1)) begin
      casez (first_be)
        4'b1??1: return BC_W'(4);
        4'b01?1, 4'b1?10: return BC_W'(3);
        4'b0011, 4'b0110, 4'b1100: return BC_W'(2);
        default: return BC_W'(1);
      endcase
    end
    bytes = (length == '0) ? BC_W'(4096) : BC_W'({length, 2'b00});
    return bytes - BC_W'(first_byte_offset(first_be)) - BC_W'(last_byte_skip(last_be));
  endfunction

endpackage

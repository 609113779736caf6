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
    // a completer abort in place of the answer of an unavailable peer
    logic stand_in;
    kntb_port_t stand_in_port;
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
    logic read;
    kntb_internal_tlp_t tlp;
  } kntb_local_out_t;

  typedef struct packed {
    kntb_desc_idx_t desc_idx;
    kntb_local_cpl_t cpl;
    logic [NUM_PORTS-1:0][SEQ_W-1:0] stamp;
  } kntb_local_stand_in_t;

endpackage

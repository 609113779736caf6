package kntb_pkg;

  // geometry
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEAT_DWS = 16;
  localparam int unsigned SLOT_BYTES = 32;

  // tlp fields
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned ID_W = 16;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned LEN_W = 10;
  localparam int unsigned BC_W = 13;
  localparam int unsigned LA_W = 7;
  localparam int unsigned TC_W = 3;
  localparam int unsigned BE_W = 4;
  localparam int unsigned MAX_PAYLOAD_BYTES = 512;

  // cell buffer
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_CELLS = 128;
  localparam int unsigned ROW_W = 7;
  localparam int unsigned NUM_CELLS = 512;
  localparam int unsigned CELL_W = 9;
  localparam int unsigned CELL_CNT_W = 10;
  localparam int unsigned ECC_WORDS = 8;
  localparam int unsigned ECC_WORD_W = 72;
  localparam int unsigned BANK_WORD_W = 576;
  localparam int unsigned MAX_TLP_CELLS = 8;
  localparam int unsigned TLP_CELL_CNT_W = 4;
  localparam int unsigned NUM_DESCS = 256;
  localparam int unsigned DESC_W = 8;
  localparam int unsigned DESC_CNT_W = 9;
  localparam int unsigned DESC_RAM_W = 256;
  localparam int unsigned CELL_RD_TAG_W = 5;
  localparam int unsigned CBUF_POP_SLOTS = 4;
  localparam int unsigned CBUF_RD_SLOTS = 8;

  // ordering
  localparam int unsigned SEQ_W = 10;
  localparam int unsigned IDO_TABLE_ENTRIES = 4;

  // tracker
  localparam int unsigned TRK_ENTRIES = 256;
  localparam int unsigned TRK_W = 8;
  localparam int unsigned TRK_GEN_W = 2;
  localparam int unsigned TRK_RESERVED_PER_SOURCE = 32;
  localparam int unsigned TRK_COUNT_W = TRK_W + 1;

  // credits
  localparam int unsigned HDR_CREDIT_INC_W = 4;
  localparam int unsigned DATA_CREDIT_INC_W = 8;
  // data credits of one tlp, up to 256 for 1,024 dws
  localparam int unsigned TLP_DATA_CREDIT_W = 9;
  localparam int unsigned CREDIT_CNT_W = 12;
  localparam int unsigned FC_UNIT_BYTES = 16;

  // translation and firewall
  localparam int unsigned BAR4_SEGMENTS = 256;
  localparam int unsigned SEG_W = 8;
  localparam int unsigned BAR2_SLOT_LOG2_MIN = 20;
  localparam int unsigned BAR2_SLOT_LOG2_MAX = 36;
  localparam int unsigned BAR4_SEG_LOG2_MIN = 12;
  localparam int unsigned BAR4_SEG_LOG2_MAX = 28;
  // outstanding receive credit limits per class
  // the header limits fill 60 of the 64 header queue entries, most of them for completions because
  // 64-byte completions need one header per cycle
  localparam int unsigned OUT_HDR_MAX_P = 24;
  localparam int unsigned OUT_HDR_MAX_NP = 8;
  localparam int unsigned OUT_HDR_MAX_CPL = 28;
  localparam int unsigned OUT_CELL_MAX = 96;
  localparam int unsigned OUT_CELL_MAX_NP = 4;
  // 256 descriptors less 16 for built completions, the non-posted reserve of 16 and the 52 posted
  // and completion headers an idle buffer may still owe
  localparam int unsigned SPLIT_POOL_MAX = 172;
  localparam int unsigned PAGE_LOG2 = 12;
  localparam int unsigned FW_ENTRIES = 32;
  localparam int unsigned FW_W = 5;
  localparam int unsigned BAR0_LOG2 = 16;
  localparam logic [3:0] BAR0_LOOKUP_PAGE = 4'h1;
  localparam int unsigned HDR_QUEUE_DEPTH = 64;

  // scheduling
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned QUANTUM_BYTES = 512;
  localparam int unsigned TB_RATE_W = 8;
  localparam int unsigned TB_DEPTH_W = 16;

  // management port
  localparam int unsigned AXIL_ADDR_W = 20;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned REG_DATA_W = 32;

  // containment
  localparam int unsigned STALL_SCORE_W = 16;
  localparam int unsigned STALL_WEIGHT_W = 8;
  localparam int unsigned TIMEOUT_W = 26;

  // statistics
  localparam int unsigned STATS_BYTES_W = 10;
  localparam int unsigned STATS_CNT_W = 48;
  localparam int unsigned STATS_READERS = NUM_PORTS + 1;
  localparam int unsigned STATS_READER_W = 3;
  localparam int unsigned STATS_RD_LATENCY = 3;

  typedef logic [PORT_W-1:0] kntb_port_t;
  typedef logic [CELL_W-1:0] kntb_cell_ptr_t;
  typedef logic [DESC_W-1:0] kntb_desc_idx_t;
  typedef logic [SEQ_W-1:0] kntb_seq_t;
  typedef logic [DATA_W-1:0] kntb_beat_t;

  typedef enum logic [1:0] {
    CLS_P   = 2'd0,
    CLS_NP  = 2'd1,
    CLS_CPL = 2'd2
  } kntb_class_e;
  localparam int unsigned NUM_CLASSES = 3;

  // the local queue of a buffer is its own-port queue in the posted slot
  localparam kntb_class_e LOCAL_QUEUE_CLASS = CLS_P;

  typedef enum logic [3:0] {
    TLP_MRD    = 4'd0,
    TLP_MWR    = 4'd1,
    TLP_CPL    = 4'd2,
    TLP_CPLD   = 4'd3,
    TLP_MRDLK  = 4'd4,
    TLP_IORD   = 4'd5,
    TLP_IOWR   = 4'd6,
    TLP_CFGRD  = 4'd7,
    TLP_CFGWR  = 4'd8,
    TLP_MSG    = 4'd9,
    TLP_MSGD   = 4'd10,
    TLP_ATOMIC = 4'd11,
    TLP_OTHER  = 4'd15
  } kntb_tlp_type_e;

  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } kntb_cpl_status_e;

  typedef struct packed {
    logic ido;
    logic ro;
    logic ns;
  } kntb_attr_t;

  typedef struct packed {
    kntb_tlp_type_e tlp_type;
    logic [ADDR_W-1:0] addr;
    logic [ID_W-1:0] requester_id;
    logic [TAG_W-1:0] tag;
    logic [LEN_W-1:0] length;
    logic [BE_W-1:0] first_be;
    logic [BE_W-1:0] last_be;
    kntb_attr_t attr;
    logic [TC_W-1:0] tc;
    logic poisoned;
    logic [ID_W-1:0] completer_id;
    kntb_cpl_status_e cpl_status;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
  } kntb_tlp_hdr_t;

  typedef struct packed {
    logic bar4;
    logic bar2;
    logic bar0;
  } kntb_bar_hit_t;

  typedef struct packed {
    logic [HDR_CREDIT_INC_W-1:0] hdr;
    logic [DATA_CREDIT_INC_W-1:0] data;
  } kntb_credit_inc_t;

  typedef struct packed {
    logic hdr;
    logic data;
  } kntb_credit_infinite_t;

  // configuration header of one port, driven by the controller
  typedef struct packed {
    logic [ID_W-1:0] bdf;
    logic [2:0] max_payload;
    logic [2:0] max_read_request;
    logic rcb_128;
    logic ro_enable;
    logic ido_enable;
    logic tag10_enable;
    logic msix_enable;
    logic msix_function_mask;
  } kntb_port_cfg_t;

  // descriptor kinds of the local queue
  typedef enum logic [1:0] {
    LOCAL_NONE      = 2'd0,
    LOCAL_BAR0      = 2'd1,
    LOCAL_REJECT_UR = 2'd2,
    LOCAL_REJECT_CA = 2'd3
  } kntb_local_kind_e;

  // one tlp as held in a cell buffer
  // local descriptors carry up to two payload dws in the cell list field
  typedef struct packed {
    kntb_tlp_type_e tlp_type;
    logic [ADDR_W-1:2] addr;
    logic [ID_W-1:0] requester_id;
    logic [TAG_W-1:0] tag;
    logic [LEN_W-1:0] length;
    logic [BE_W-1:0] first_be;
    logic [BE_W-1:0] last_be;
    kntb_attr_t attr;
    logic [TC_W-1:0] tc;
    logic poisoned;
    kntb_cpl_status_e cpl_status;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
    logic order_free;
    kntb_seq_t stamp;
    kntb_local_kind_e local_kind;
    logic [TRK_W-1:0] trk_entry;
    logic [TRK_W-1:0] trk_first;
    logic contain_epoch;
    // a completion received after a posted write toward its requester that the fence dropped
    logic behind_fence_drop;
    // a request that passed its checks, and the peer it was sent toward
    logic peer_valid;
    kntb_port_t peer_port;
    logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] cells;
  } kntb_desc_t;

  typedef struct packed {
    logic [TRK_GEN_W-1:0] generation;
    logic [TRK_W-1:0] index;
  } kntb_trk_tag_t;

  // static part of a tracker entry, written at allocation
  typedef struct packed {
    kntb_port_t source;
    logic [ID_W-1:0] requester_id;
    logic [TAG_W-1:0] tag;
    logic [LA_W-1:0] lower_addr;
    logic [BC_W-1:0] byte_count;
    kntb_attr_t attr;
    logic [TC_W-1:0] tc;
    logic chain_first;
    logic chain_last;
    logic [BC_W-1:0] sub_bytes;
  } kntb_trk_entry_t;

  // tracker action on a completion
  typedef enum logic [2:0] {
    TRK_DO_DROP  = 3'd0,
    TRK_DO_QUEUE = 3'd1,
    TRK_DO_HOLD  = 3'd2,
    TRK_DO_LINK  = 3'd3,
    TRK_DO_FREE  = 3'd4,
    TRK_DO_SYNTH = 3'd5
  } kntb_trk_action_e;

  typedef struct packed {
    logic lookup;
    kntb_trk_action_e action;
    kntb_port_t source;
    logic [TRK_W-1:0] entry;
    logic [TRK_W-1:0] first;
    kntb_desc_idx_t desc_idx;
    logic [ID_W-1:0] requester_id;
    logic [TAG_W-1:0] tag;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
    kntb_cpl_status_e cpl_status;
    logic malformed;
    kntb_attr_t attr;
    logic [TC_W-1:0] tc;
  } kntb_trk_result_t;

  // one transmit piece, as granted by the scheduler
  typedef struct packed {
    kntb_port_t source;
    logic internal;
    kntb_class_e tlp_class;
    kntb_desc_idx_t desc_idx;
    kntb_tlp_hdr_t hdr;
    logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] cells;
    logic [TLP_CELL_CNT_W-1:0] num_cells;
    logic [63:0] inline_data;
    logic last_piece;
    logic [3:0] first_dw;
    logic [TLP_CELL_CNT_W-1:0] join_cells;
    logic [4:0] join_dws;
    kntb_desc_idx_t join_desc_idx;
    logic join_free;
    logic [TLP_CELL_CNT_W-1:0] keep_cells;
    logic join_free_cells;
    logic [TLP_CELL_CNT_W-1:0] lead_cells;
  } kntb_piece_t;

  // operations of the ingress on its own buffer, in lookup order
  typedef enum logic [2:0] {
    ENQ_QUEUE = 3'd0,
    ENQ_HOLD  = 3'd1,
    ENQ_LINK  = 3'd2,
    ENQ_FREE  = 3'd3,
    ENQ_SYNTH = 3'd4
  } kntb_enq_op_e;

  // tlp of the internal source of one port
  typedef struct packed {
    kntb_tlp_hdr_t hdr;
    logic [63:0] data;
    logic [NUM_PORTS-1:0][SEQ_W-1:0] stamp;
  } kntb_internal_tlp_t;

  // register access from a bar0 queue
  typedef struct packed {
    logic write;
    logic [BAR0_LOG2-1:2] offset;
    logic two_dw;
    logic [BE_W-1:0] first_be;
    logic [BE_W-1:0] last_be;
    logic [63:0] data;
  } kntb_bar0_req_t;

  typedef struct packed {
    logic error;
    logic [63:0] data;
  } kntb_bar0_rsp_t;

  typedef struct packed {
    logic valid;
    logic [SEG_W-1:0] index;
    logic [63:0] entry;
  } kntb_table_wr_t;

  // bar4 segment entry
  typedef struct packed {
    logic valid;
    kntb_port_t peer;
    logic [ADDR_W-1:PAGE_LOG2] base;
    logic [8:0] reserved;
  } kntb_segment_t;

  typedef enum logic [1:0] {
    FW_OFF   = 2'd0,
    FW_ID    = 2'd1,
    FW_BUS   = 2'd2
  } kntb_fw_mode_e;

  typedef struct packed {
    kntb_fw_mode_e mode;
    logic [ID_W-1:0] id;
    logic [7:0] bus_last;
    logic [5:0] reserved;
  } kntb_fw_entry_t;

  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_XLATE_MISS    = 4'd1,
    ERR_PARTITION     = 4'd2,
    ERR_APERTURE      = 4'd3,
    ERR_FIREWALL      = 4'd4,
    ERR_UNEXPECTED    = 4'd5,
    ERR_UNSUPPORTED   = 4'd6,
    ERR_MALFORMED     = 4'd7,
    ERR_ECC_CORR      = 4'd8,
    ERR_ECC_UNCORR    = 4'd9,
    ERR_TIMEOUT       = 4'd10,
    ERR_BAR0_ACCESS   = 4'd11,
    ERR_RX_OVERFLOW   = 4'd12,
    ERR_UNAVAILABLE   = 4'd13
  } kntb_err_code_e;

  typedef struct packed {
    logic valid;
    kntb_err_code_e code;
    kntb_tlp_hdr_t hdr;
  } kntb_err_event_t;

  // programmed state of one port, held by the register file
  typedef struct packed {
    logic [5:0] bar2_slot_log2;
    logic [NUM_PORTS-1:0] bar2_window_enable;
    logic [NUM_PORTS-1:0][ADDR_W-1:BAR2_SLOT_LOG2_MIN] bar2_window_base;
    logic [4:0] bar4_segment_log2;
    logic [ADDR_W-1:PAGE_LOG2] aperture_base;
    logic [ADDR_W-1:PAGE_LOG2] aperture_limit;
    logic firewall_enable;
    logic [NUM_PORTS-1:0][WEIGHT_W-1:0] weight;
    logic [NUM_PORTS-1:0][TB_RATE_W-1:0] bucket_rate;
    logic [NUM_PORTS-1:0][TB_DEPTH_W-1:0] bucket_depth;
    logic [NUM_PORTS-1:0][CELL_CNT_W-1:0] dest_cap;
    logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] cell_reserve;
    logic [NUM_CLASSES-1:0][DESC_CNT_W-1:0] desc_reserve;
    logic [CELL_CNT_W-1:0] split_pool;
    logic [STALL_WEIGHT_W-1:0] stall_weight;
    logic [STALL_SCORE_W-1:0] stall_threshold;
    logic [TIMEOUT_W-1:0] timeout_cycles;
  } kntb_port_regs_t;

  typedef struct packed {
    logic [NUM_PORTS-1:0][NUM_PORTS-1:0] partition;
    kntb_port_regs_t [NUM_PORTS-1:0] port;
  } kntb_cfg_t;

  typedef enum logic [1:0] {
    STATS_BYTES  = 2'd0,
    STATS_TLPS   = 2'd1,
    STATS_STALLS = 2'd2
  } kntb_stats_counter_e;

  // one 32-bit read of a pair counter
  typedef struct packed {
    logic [STATS_READER_W-1:0] reader;
    kntb_port_t source;
    kntb_port_t dest;
    kntb_stats_counter_e counter;
    logic high;
  } kntb_stats_rd_req_t;

  // containment status of one port, toward the register file
  typedef struct packed {
    logic link_down;
    logic hot_reset;
    logic flr;
    logic stall;
  } kntb_ctn_cause_t;

  typedef struct packed {
    logic fenced;
    logic blocked;
    logic purge_done;
    logic release_held;
    kntb_ctn_cause_t cause;
  } kntb_ctn_status_t;

  // cell error injection, one request per arm of ECC_INJECT
  localparam int unsigned ECC_BIT_W = 10;

  typedef struct packed {
    logic valid;
    logic two;
    logic [ECC_BIT_W-1:0] bit_b;
    logic [ECC_BIT_W-1:0] bit_a;
  } kntb_ecc_inject_t;

  // tlps an ingress discarded for containment in one cycle
  typedef struct packed {
    logic [1:0] fenced;
    logic bar0;
    logic blocked;
  } kntb_ing_drops_t;

  // payload dws of a tlp, length zero meaning 1024
  function automatic logic [LEN_W:0] length_dws(input logic [LEN_W-1:0] length);
    return (length == '0) ? (LEN_W + 1)'(1024) : {1'b0, length};
  endfunction

  // credit size of a tlp payload in flow control units
  function automatic logic [TLP_DATA_CREDIT_W-1:0] data_credits(input logic [LEN_W-1:0] length);
    return TLP_DATA_CREDIT_W'((length_dws(length) + (LEN_W + 1)'(FC_UNIT_BYTES / 4 - 1)) >>
                              $clog2(FC_UNIT_BYTES / 4));
  endfunction

  function automatic logic tlp_has_data(input kntb_tlp_type_e tlp_type);
    return tlp_type inside {TLP_MWR, TLP_CPLD, TLP_IOWR, TLP_CFGWR, TLP_MSGD, TLP_ATOMIC};
  endfunction

  function automatic kntb_class_e tlp_class(input kntb_tlp_type_e tlp_type);
    case (tlp_type)
      TLP_MWR, TLP_MSG, TLP_MSGD: return CLS_P;
      TLP_CPL, TLP_CPLD: return CLS_CPL;
      default: return CLS_NP;
    endcase
  endfunction

  function automatic logic [9:0] max_payload_bytes(input logic [2:0] code);
    case (code)
      3'd0: return 10'd128;
      3'd1: return 10'd256;
      default: return 10'd512;
    endcase
  endfunction

  function automatic logic [12:0] max_read_bytes(input logic [2:0] code);
    case (code)
      3'd0: return 13'd128;
      3'd1: return 13'd256;
      3'd2: return 13'd512;
      3'd3: return 13'd1024;
      3'd4: return 13'd2048;
      default: return 13'd4096;
    endcase
  endfunction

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
    bytes = BC_W'({length_dws(length), 2'b00});
    return bytes - BC_W'(first_byte_offset(first_be)) - BC_W'(last_byte_skip(last_be));
  endfunction

  // interrupt write requests from the register file to the msix unit of a port
  localparam int unsigned MSIX_VECTORS = 32;
  localparam int unsigned MSIX_VECTOR_W = 5;
  localparam int unsigned MSIX_SLOTS = 4;

  // bar0 requests the register file holds per port
  localparam int unsigned REGS_BAR0_SLOTS = 4;

  typedef struct packed {
    logic [ADDR_W-1:2] addr;
    logic [REG_DATA_W-1:0] data;
  } kntb_msix_req_t;

  // a stamp is unmet while it lies in the window of posted writes enqueued and not yet retired
  function automatic logic stamp_unmet(input kntb_seq_t stamp, input kntb_seq_t retired,
                                       input kntb_seq_t enqueued);
    kntb_seq_t ahead;
    kntb_seq_t window;
    ahead  = stamp - retired;
    window = enqueued - retired;
    return (ahead != '0) && (ahead <= window);
  endfunction

  // an internal tlp is marked at a purge when its stamp for a purged port is unmet
  function automatic logic purge_hit(input logic [NUM_PORTS-1:0] purge,
                                     input logic [NUM_PORTS-1:0][SEQ_W-1:0] stamp,
                                     input kntb_seq_t [NUM_PORTS-1:0] retired,
                                     input kntb_seq_t [NUM_PORTS-1:0] enqueued);
    logic hit;
    hit = 1'b0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      hit = hit || (purge[source] && stamp_unmet(stamp[source], retired[source], enqueued[source]));
    end
    return hit;
  endfunction

endpackage

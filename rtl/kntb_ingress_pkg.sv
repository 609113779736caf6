package kntb_ingress_pkg;
  import kntb_pkg::*;

  localparam int unsigned HQ_BANKS = 2;
  localparam int unsigned HQ_IDX_W = $clog2(HDR_QUEUE_DEPTH);
  localparam int unsigned HQ_BANK_DEPTH = HDR_QUEUE_DEPTH / HQ_BANKS;
  localparam int unsigned PAYLOAD_BYTES_W = 13;
  localparam int unsigned PAGE_W = ADDR_W - PAGE_LOG2;
  // four lookups in flight and four tracker operations
  localparam int unsigned TRK_RESULT_DEPTH = 8;
  localparam int unsigned TRK_RESULT_DEPTH_W = $clog2(TRK_RESULT_DEPTH);
  localparam int unsigned READBACK_WAIT_MAX = 8;
  localparam int unsigned READBACK_WAIT_W = 4;
  localparam int unsigned LOOKUP_WRITES_W = 7;

  // header queue entry
  typedef struct packed {
    kntb_tlp_hdr_t hdr;
    kntb_bar_hit_t bar_hit;
    logic malformed;
    logic discard;
    logic [TLP_CELL_CNT_W-1:0] num_cells;
    logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] cells;
    logic [63:0] first_data;
  } kntb_hq_entry_t;

  localparam int unsigned HQ_ENTRY_W = $bits(kntb_hq_entry_t);

  typedef enum logic [2:0] {
    ROUTE_PEER_REQ,
    ROUTE_BAR0,
    ROUTE_BAR0_BAD,
    ROUTE_CPL,
    ROUTE_UNSUPPORTED,
    ROUTE_MALFORMED
  } kntb_route_e;

  // lookup stage contents
  typedef struct packed {
    kntb_hq_entry_t entry;
    kntb_route_e route;
    logic page_cross;
    logic firewall_pass;
    logic bar2;
    logic [SEG_W-1:0] segment;
  } kntb_lookup_stage2_t;

  typedef struct packed {
    kntb_lookup_stage2_t base;
    logic xlate_hit;
    kntb_port_t peer;
    logic [ADDR_W-1:0] addr;
    logic partition_pass;
  } kntb_lookup_stage3_t;

  typedef struct packed {
    kntb_lookup_stage3_t base;
    logic base_high_above;
    logic base_high_equal;
    logic base_low_reached;
    logic limit_high_below;
    logic limit_high_equal;
    logic limit_low_below;
    logic limit_low_equal;
  } kntb_lookup_stage4_t;

  function automatic logic [PAYLOAD_BYTES_W-1:0] payload_bytes(input kntb_tlp_type_e tlp_type,
                                                               input logic [LEN_W-1:0] length);
    if (!tlp_has_data(tlp_type)) return '0;
    return PAYLOAD_BYTES_W'({length_dws(length), 2'b00});
  endfunction

  // mask of the address bits below 2^log2
  function automatic logic [ADDR_W-1:0] low_mask(input logic [5:0] log2);
    logic [ADDR_W-1:0] mask;
    for (int bit_index = 0; bit_index < ADDR_W; bit_index++) begin
      mask[bit_index] = 6'(bit_index) < log2;
    end
    return mask;
  endfunction

  function automatic kntb_enq_op_e trk_op_code(input kntb_trk_action_e action);
    case (action)
      TRK_DO_LINK:  return ENQ_LINK;
      TRK_DO_FREE:  return ENQ_FREE;
      TRK_DO_SYNTH: return ENQ_SYNTH;
      TRK_DO_HOLD:  return ENQ_HOLD;
      default:      return ENQ_QUEUE;
    endcase
  endfunction

endpackage

package kntb_sched_pkg;

  import kntb_pkg::*;

  // widths
  localparam int unsigned PIECE_DW_W = LEN_W + 1;
  localparam int unsigned COST_W = 13;
  localparam int unsigned DEFICIT_W = 14;
  localparam int unsigned TOKEN_W = 21;
  localparam int unsigned CREDIT_W = CREDIT_CNT_W + 2;
  localparam int unsigned DATA_NEED_W = 8;
  localparam int unsigned PREFETCH_DEPTH = 13;
  localparam int unsigned PREFETCH_CNT_W = 4;
  localparam int unsigned PREFETCH_FLOPS = 4;
  localparam int unsigned PREFETCH_TAIL = 8;
  localparam int unsigned PAGE_DW_W = PAGE_LOG2 - 2;
  localparam int unsigned CPL_DW_W = 8;
  localparam int unsigned READ_SIZES = 5;
  localparam int unsigned TAIL_CELLS = 3;
  localparam int unsigned TAIL_DW_W = 5;

  // credits of the tlps of one beat that the transmit stop removed, up to two starts
  localparam int unsigned REFUND_DATA_W = DATA_NEED_W + 2;

  typedef struct packed {
    logic [1:0] hdr;
    logic [REFUND_DATA_W-1:0] data;
  } kntb_credit_refund_t;

  // a tlp without payload costs the half beat its header occupies
  localparam logic [COST_W-1:0] HEADER_ONLY_COST = COST_W'(SLOT_BYTES);

  // head of one source and class
  typedef struct packed {
    logic valid;
    logic met;
    logic needs_tag;
    logic [DATA_NEED_W-1:0] data_need;
    logic [COST_W-1:0] cost;
    logic [CELL_CNT_W-1:0] reserve_cells;
  } kntb_sched_cand_t;

  // current piece of a head
  typedef struct packed {
    logic [ADDR_W-1:2] addr;
    logic [PIECE_DW_W-1:0] dws;
    logic [BE_W-1:0] first_be;
    logic [BE_W-1:0] last_be;
    logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] cells;
    logic [TLP_CELL_CNT_W-1:0] num_cells;
    logic last;
    logic chain_first;
    logic [BC_W-1:0] sub_bytes;
    logic [CELL_CNT_W-1:0] reserve_cells;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
    logic [3:0] first_dw;
    logic desc_keep;
    logic [TLP_CELL_CNT_W-1:0] join_cells;
    logic [TAIL_DW_W-1:0] join_dws;
    kntb_desc_idx_t join_desc_idx;
    logic join_free;
    logic join_poisoned;
    logic [TLP_CELL_CNT_W-1:0] lead_cells;
  } kntb_reseg_piece_t;

  // held completion tail
  typedef struct packed {
    logic [ID_W-1:0] requester_id;
    logic [TAG_W-1:0] tag;
    kntb_desc_idx_t idx;
    logic [TAIL_CELLS-1:0][CELL_W-1:0] cells;
    logic [1:0] num_cells;
    logic [3:0] first_dw;
    logic [TAIL_DW_W-1:0] dws;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
    logic poisoned;
  } kntb_reseg_tail_t;

  // tracker fields of a read
  typedef struct packed {
    logic [LA_W-1:0] lower_addr;
    logic [BC_W-1:0] byte_count;
  } kntb_read_span_t;

  // descriptor with its first piece
  typedef struct packed {
    kntb_desc_idx_t idx;
    kntb_desc_t desc;
    logic [PIECE_DW_W-1:0] first_dws;
    logic [BE_W-1:0] first_last_be;
    logic [TLP_CELL_CNT_W-1:0] first_cells;
    logic first_last;
    logic [PIECE_DW_W-1:0] rest_dws;
    logic has_data;
    logic [DATA_NEED_W-1:0] data_need;
    logic [COST_W-1:0] cost;
    kntb_read_span_t read_span;
    logic over_payload;
    logic [READ_SIZES-1:0] over_read;
    logic [PAGE_DW_W-1:0] end_dw;
    logic cpl_partial;
    logic [TAIL_DW_W-1:0] cpl_end_dw;
  } kntb_head_t;

  // where the head of a queue comes from in the next cycle
  typedef enum logic [1:0] {
    HEAD_KEEP   = 2'd0,
    HEAD_SECOND = 2'd1,
    HEAD_RETURN = 2'd2
  } kntb_head_select_e;

  function automatic logic [TLP_CELL_CNT_W-1:0] dws_cells(input logic [PIECE_DW_W-1:0] dws);
    logic [PIECE_DW_W-1:0] rounded;
    rounded = dws + PIECE_DW_W'(BEAT_DWS - 1);
    return TLP_CELL_CNT_W'(rounded >> 4);
  endfunction

  // byte count and lower address of a read
  function automatic kntb_read_span_t read_span(
      input logic [LA_W-1:2] addr, input logic [LEN_W-1:0] length, input logic [BE_W-1:0] first_be,
      input logic [BE_W-1:0] last_be);
    kntb_read_span_t span;
    span.byte_count = read_byte_count(length, first_be, last_be);
    span.lower_addr = {addr[LA_W-1:2], first_byte_offset(first_be)};
    return span;
  endfunction

  // first piece of a descriptor
  function automatic kntb_head_t head_info(input kntb_desc_idx_t idx, input kntb_desc_t desc,
                                           input logic [2:0] max_payload, input logic split);
    kntb_head_t head;
    logic [PIECE_DW_W-1:0] payload_dws;
    logic [PIECE_DW_W-1:0] limit_dws;
    logic several;

    payload_dws = length_dws(desc.length);
    limit_dws = PIECE_DW_W'(max_payload_bytes(max_payload) >> 2);
    several = split && (payload_dws > limit_dws);

    head.idx = idx;
    head.desc = desc;
    head.has_data = tlp_has_data(desc.tlp_type);
    head.first_dws = several ? limit_dws : payload_dws;
    head.first_last_be = several ? 4'hf : desc.last_be;
    head.first_cells = head.has_data ? dws_cells(head.first_dws) : '0;
    head.first_last = !several;
    head.rest_dws = several ? payload_dws - limit_dws : '0;
    head.data_need = head.has_data ? DATA_NEED_W'(data_credits(LEN_W'(head.first_dws))) : '0;
    head.cost = head.has_data ? COST_W'({head.first_dws, 2'b00}) : HEADER_ONLY_COST;
    head.read_span = read_span(desc.addr[LA_W-1:2], desc.length, desc.first_be, desc.last_be);
    head.over_payload = head.has_data && (payload_dws > limit_dws);
    for (int size = 0; size < READ_SIZES; size++) begin
      head.over_read[size] = payload_dws > (PIECE_DW_W'(32) << size);
    end
    head.end_dw = desc.addr[PAGE_LOG2-1:2] + PAGE_DW_W'(payload_dws - PIECE_DW_W'(1));
    head.cpl_partial = head.has_data &&
        (desc.byte_count > BC_W'({payload_dws, 2'b00}) - BC_W'(desc.lower_addr[1:0]));
    head.cpl_end_dw = desc.lower_addr[LA_W-1:2] + TAIL_DW_W'(payload_dws);
    return head;
  endfunction

  // quantum of a source in bytes, weight zero acting as one
  function automatic logic [DEFICIT_W-1:0] weight_quantum(input logic [WEIGHT_W-1:0] weight);
    logic [WEIGHT_W-1:0] effective;
    effective = (weight == '0) ? WEIGHT_W'(1) : weight;
    return DEFICIT_W'(effective) << $clog2(QUANTUM_BYTES);
  endfunction

  // lowest set entry of a mask
  function automatic logic [TRK_W:0] lowest_entry(input logic [TRK_ENTRIES-1:0] pick);
    logic [TRK_ENTRIES-1:0] found;
    logic [TRK_ENTRIES-1:0][TRK_W-1:0] lowest;
    found  = pick;
    lowest = '0;
    for (int level = 1; level <= TRK_W; level++) begin
      for (int pair = 0; pair < (TRK_ENTRIES >> level); pair++) begin
        lowest[pair] = found[2*pair] ? lowest[2*pair] :
            (lowest[2*pair+1] | TRK_W'(1 << (level - 1)));
        found[pair] = found[2*pair] || found[2*pair+1];
      end
    end
    return {found[0], lowest[0]};
  endfunction

endpackage

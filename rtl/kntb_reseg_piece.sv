module kntb_reseg_piece
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter kntb_class_e CLASS = CLS_P
) (
  input logic clk,
  input logic rst_n,
  input logic [2:0] ctl_reseg_max_payload,
  input logic [2:0] ctl_reseg_max_read,
  input logic ctl_reseg_rcb_128,

  input logic prefetch_reseg_load,
  input kntb_head_t prefetch_reseg_head,
  input logic sched_reseg_advance,
  input logic sched_reseg_grant,
  input logic sched_reseg_flush,
  input logic sched_reseg_tail_taken,
  input logic sched_reseg_marked = 1'b0,
  input logic sched_reseg_drop = 1'b0,
  input logic sched_reseg_armed = 1'b1,
  input logic issue_reseg_part_busy = 1'b0,
  input logic prefetch_reseg_second_valid = 1'b0,
  input kntb_head_t prefetch_reseg_second = '0,

  output kntb_reseg_piece_t reseg_piece,
  output logic [DATA_NEED_W-1:0] reseg_data_need,
  output logic [COST_W-1:0] reseg_cost,
  output kntb_read_span_t reseg_read_span,
  output logic reseg_hold,
  output logic reseg_pop,
  output logic reseg_tail_free_valid,
  output kntb_desc_idx_t reseg_tail_free_idx,
  output logic reseg_tail_held
);

  localparam int unsigned LIMIT_CELLS_W = $clog2(MAX_TLP_CELLS + 1);

  logic [PIECE_DW_W-1:0] piece_limit_dws;
  logic [LIMIT_CELLS_W-1:0] piece_limit_cells;
  kntb_reseg_piece_t piece_q;
  kntb_reseg_piece_t load_piece;
  kntb_reseg_piece_t advance_piece;
  kntb_reseg_piece_t piece_d;
  logic [DATA_NEED_W-1:0] load_data_need;
  logic [COST_W-1:0] load_cost;
  logic [DATA_NEED_W-1:0] advance_data_need;
  logic [COST_W-1:0] advance_cost;
  logic [DATA_NEED_W-1:0] data_need_d;
  logic [COST_W-1:0] cost_d;
  logic piece_en;
  logic fix_d;
  logic fix_more;
  logic fix_q;
  kntb_reseg_piece_t fix_piece;
  logic [DATA_NEED_W-1:0] fix_data_need;
  logic [COST_W-1:0] fix_cost;

  assign piece_limit_dws   = PIECE_DW_W'(max_payload_bytes(ctl_reseg_max_payload) >> 2);
  assign piece_limit_cells = LIMIT_CELLS_W'(max_payload_bytes(ctl_reseg_max_payload) >> 6);

  // the first piece of a new head uses only bit masks and one increment, because the grant of
  // the same cycle selects the load
  if (CLASS == CLS_P) begin : g_posted
    assign fix_d = 1'b0;
    assign fix_piece = piece_q;
    assign fix_data_need = reseg_data_need;
    assign fix_cost = reseg_cost;

    // addresses below 4 KB are added, because no piece crosses a 4 KB boundary
    logic [PIECE_DW_W-1:0] rest_q;
    logic [PIECE_DW_W-1:0] rest_d;
    logic [BE_W-1:0] last_be_q;

    always_comb begin
      load_piece = '0;
      load_piece.addr = prefetch_reseg_head.desc.addr;
      load_piece.dws = prefetch_reseg_head.first_dws;
      load_piece.first_be = prefetch_reseg_head.desc.first_be;
      load_piece.last_be = prefetch_reseg_head.first_last_be;
      load_piece.cells = prefetch_reseg_head.desc.cells;
      load_piece.num_cells = prefetch_reseg_head.first_cells;
      load_piece.last = prefetch_reseg_head.first_last;
      load_data_need = prefetch_reseg_head.data_need;
      load_cost = prefetch_reseg_head.cost;
    end

    always_comb begin
      logic [PIECE_DW_W-1:0] advance_rest;
      advance_piece = piece_q;
      advance_rest = (rest_q > piece_limit_dws) ? rest_q - piece_limit_dws : '0;
      advance_piece.addr[PAGE_LOG2-1:2] = piece_q.addr[PAGE_LOG2-1:2] +
          PAGE_DW_W'(piece_limit_dws);
      advance_piece.dws = (rest_q > piece_limit_dws) ? piece_limit_dws : rest_q;
      advance_piece.last = (rest_q <= piece_limit_dws);
      advance_piece.num_cells = dws_cells(advance_piece.dws);
      advance_piece.cells = piece_q.cells >> (CELL_W * piece_limit_cells);

      // a one-dw last piece carries the original last enables in first_be
      if (advance_piece.last && (advance_piece.dws == PIECE_DW_W'(1))) begin
        advance_piece.first_be = last_be_q;
        advance_piece.last_be  = 4'h0;
      end else begin
        advance_piece.first_be = 4'hf;
        advance_piece.last_be  = advance_piece.last ? last_be_q : 4'hf;
      end

      // later pieces of a posted write always carry data
      advance_data_need = DATA_NEED_W'(data_credits(LEN_W'(advance_piece.dws)));
      advance_cost = COST_W'({advance_piece.dws, 2'b00});
      rest_d = prefetch_reseg_load ? prefetch_reseg_head.rest_dws : advance_rest;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rest_q <= '0;
        last_be_q <= '0;
      end else if (piece_en) begin
        rest_q <= rest_d;
        if (prefetch_reseg_load) begin
          last_be_q <= prefetch_reseg_head.desc.last_be;
        end
      end
    end

    assign reseg_read_span = '0;

    assign fix_more = 1'b0;
    assign reseg_pop = 1'b0;
    assign reseg_tail_free_valid = 1'b0;
    assign reseg_tail_free_idx = '0;
    assign reseg_tail_held = 1'b0;

    logic unused_posted;
    assign unused_posted = ^{ctl_reseg_max_read, ctl_reseg_rcb_128, sched_reseg_grant,
                            sched_reseg_flush, sched_reseg_tail_taken, sched_reseg_marked,
                            sched_reseg_drop, sched_reseg_armed, prefetch_reseg_second_valid,
                            prefetch_reseg_second, issue_reseg_part_busy};

  end else if (CLASS == CLS_NP) begin : g_read
    // read cut
    // only the last dw of the read is kept, so a sub-request ends at a mask of its address and no
    // count is subtracted
    logic [PAGE_DW_W-1:0] read_mask;
    logic [PAGE_DW_W-1:0] end_dw_q;
    logic [BE_W-1:0] last_be_q;
    logic [READ_SIZES-1:0] read_size;

    assign read_mask = PAGE_DW_W'((max_read_bytes(ctl_reseg_max_read) >> 2) - 13'd1);

    // cut per size
    always_comb begin
      for (int size = 0; size < READ_SIZES; size++) begin
        read_size[size] = ctl_reseg_max_read == 3'(size);
      end
    end

    // first sub-request
    always_comb begin
      logic [PAGE_DW_W-1:0] start_dw;
      logic [PAGE_DW_W-1:0] to_boundary;
      logic several;
      logic single_dw;
      start_dw = prefetch_reseg_head.desc.addr[PAGE_LOG2-1:2];
      to_boundary = ~start_dw & read_mask;
      several = |(prefetch_reseg_head.over_read & read_size);
      single_dw = several && (to_boundary == '0);

      load_piece = '0;
      load_piece.addr = prefetch_reseg_head.desc.addr;
      load_piece.first_be = prefetch_reseg_head.desc.first_be;
      load_piece.chain_first = 1'b1;
      fix_d = several;
      if (several) begin
        load_piece.dws = PIECE_DW_W'(to_boundary);
        load_piece.last_be = single_dw ? 4'h0 : 4'hf;
        load_piece.sub_bytes = BC_W'({
          to_boundary, ~first_byte_offset(prefetch_reseg_head.desc.first_be)
        });
        load_piece.last = 1'b0;
      end else begin
        load_piece.dws = prefetch_reseg_head.first_dws;
        load_piece.last_be = prefetch_reseg_head.desc.last_be;
        load_piece.sub_bytes = prefetch_reseg_head.read_span.byte_count;
        load_piece.last = 1'b1;
      end
      load_data_need = '0;
      load_cost = HEADER_ONLY_COST;
    end

    // the first sub-request loads its length and byte count less one and adds one in the next
    // cycle, in which the head is held, so that no carry chain follows the grant
    always_comb begin
      fix_piece = piece_q;
      fix_piece.dws = piece_q.dws + PIECE_DW_W'(1);
      fix_piece.sub_bytes = piece_q.sub_bytes + BC_W'(1);
    end

    assign fix_data_need = reseg_data_need;
    assign fix_cost = reseg_cost;

    // later sub-requests
    always_comb begin
      logic [PAGE_DW_W-1:0] start_dw;
      logic [PAGE_DW_W-1:0] tail_dw;
      logic last;
      logic single_dw;
      start_dw = (piece_q.addr[PAGE_LOG2-1:2] | read_mask) + PAGE_DW_W'(1);
      tail_dw = end_dw_q & read_mask;
      last = ((start_dw ^ end_dw_q) & ~read_mask) == '0;
      single_dw = last && (tail_dw == '0);

      advance_piece = piece_q;
      advance_piece.addr[PAGE_LOG2-1:2] = start_dw;
      advance_piece.chain_first = 1'b0;
      advance_piece.last = last;
      if (last) begin
        advance_piece.dws = PIECE_DW_W'(tail_dw) + PIECE_DW_W'(1);
        advance_piece.first_be = single_dw ? last_be_q : 4'hf;
        advance_piece.last_be = single_dw ? 4'h0 : last_be_q;
        advance_piece.sub_bytes = BC_W'({tail_dw, ~last_byte_skip(last_be_q)}) + BC_W'(1);
        advance_piece.reserve_cells = CELL_CNT_W'(tail_dw >> 4) + CELL_CNT_W'(1);
      end else begin
        advance_piece.dws = PIECE_DW_W'(read_mask) + PIECE_DW_W'(1);
        advance_piece.first_be = 4'hf;
        advance_piece.last_be = 4'hf;
        advance_piece.sub_bytes = BC_W'({read_mask, 2'b11}) + BC_W'(1);
        advance_piece.reserve_cells = CELL_CNT_W'(read_mask >> 4) + CELL_CNT_W'(1);
      end
      advance_data_need = '0;
      advance_cost = HEADER_ONLY_COST;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_dw_q <= '0;
        last_be_q <= '0;
        reseg_read_span <= '0;
      end else if (prefetch_reseg_load) begin
        end_dw_q <= prefetch_reseg_head.end_dw;
        last_be_q <= prefetch_reseg_head.desc.last_be;
        reseg_read_span <= prefetch_reseg_head.read_span;
      end
    end

    assign fix_more = 1'b0;
    assign reseg_pop = 1'b0;
    assign reseg_tail_free_valid = 1'b0;
    assign reseg_tail_free_idx = '0;
    assign reseg_tail_held = 1'b0;

    logic unused_read;
    assign unused_read = ^{ctl_reseg_rcb_128, piece_limit_dws, piece_limit_cells, sched_reseg_grant,
                          sched_reseg_flush, sched_reseg_tail_taken, sched_reseg_marked,
                          sched_reseg_drop, sched_reseg_armed, prefetch_reseg_second_valid,
                          prefetch_reseg_second, issue_reseg_part_busy};

  end else begin : g_completion
    kntb_reseg_cpl u_cpl (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ctl_reseg_max_payload      (ctl_reseg_max_payload),
      .ctl_reseg_rcb_128          (ctl_reseg_rcb_128),
      .prefetch_reseg_load        (prefetch_reseg_load),
      .prefetch_reseg_head        (prefetch_reseg_head),
      .sched_reseg_advance        (sched_reseg_advance),
      .sched_reseg_grant          (sched_reseg_grant),
      .sched_reseg_flush          (sched_reseg_flush),
      .sched_reseg_tail_taken     (sched_reseg_tail_taken),
      .sched_reseg_marked         (sched_reseg_marked),
      .sched_reseg_drop           (sched_reseg_drop),
      .sched_reseg_armed          (sched_reseg_armed),
      .issue_reseg_part_busy      (issue_reseg_part_busy),
      .prefetch_reseg_second_valid(prefetch_reseg_second_valid),
      .prefetch_reseg_second      (prefetch_reseg_second),
      .piece_cpl_piece_q          (piece_q),
      .piece_cpl_fix_q            (fix_q),
      .cpl_piece_load             (load_piece),
      .cpl_piece_load_data_need   (load_data_need),
      .cpl_piece_load_cost        (load_cost),
      .cpl_piece_fix_load         (fix_d),
      .cpl_piece_fix_more         (fix_more),
      .cpl_piece_fix              (fix_piece),
      .cpl_piece_fix_data_need    (fix_data_need),
      .cpl_piece_fix_cost         (fix_cost),
      .cpl_piece_advance          (advance_piece),
      .cpl_piece_advance_data_need(advance_data_need),
      .cpl_piece_advance_cost     (advance_cost),
      .reseg_pop                  (reseg_pop),
      .reseg_tail_free_valid      (reseg_tail_free_valid),
      .reseg_tail_free_idx        (reseg_tail_free_idx),
      .reseg_tail_held            (reseg_tail_held)
    );

    assign reseg_read_span = '0;

    logic unused_completion;
    assign unused_completion = ^{ctl_reseg_max_read, piece_limit_dws, piece_limit_cells};
  end

  always_comb begin
    if (prefetch_reseg_load) begin
      piece_d = load_piece;
      data_need_d = load_data_need;
      cost_d = load_cost;
    end else if (fix_q) begin
      piece_d = fix_piece;
      data_need_d = fix_data_need;
      cost_d = fix_cost;
    end else begin
      piece_d = advance_piece;
      data_need_d = advance_data_need;
      cost_d = advance_cost;
    end
  end

  assign piece_en = prefetch_reseg_load || fix_q || sched_reseg_advance;

  logic unused_head_fields;
  assign unused_head_fields = ^prefetch_reseg_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_q <= 1'b0;
    end else begin
      fix_q <= prefetch_reseg_load ? fix_d : fix_more;
    end
  end

  assign reseg_hold = fix_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_q <= '0;
      reseg_data_need <= '0;
      reseg_cost <= '0;
    end else if (piece_en) begin
      piece_q <= piece_d;
      reseg_data_need <= data_need_d;
      reseg_cost <= cost_d;
    end
  end

  assign reseg_piece = piece_q;

endmodule

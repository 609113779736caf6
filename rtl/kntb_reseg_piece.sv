module kntb_reseg_piece
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter bit SPLIT = 1'b0,
  parameter bit READ  = 1'b0
) (
  input logic clk,
  input logic rst_n,
  input logic [2:0] ctl_reseg_max_payload,

  input logic prefetch_reseg_load,
  input kntb_head_t prefetch_reseg_head,
  input logic sched_reseg_advance,

  output kntb_reseg_piece_t reseg_piece,
  output logic [DATA_NEED_W-1:0] reseg_data_need,
  output logic [COST_W-1:0] reseg_cost,
  output kntb_read_span_t reseg_read_span
);

  localparam int unsigned LIMIT_CELLS_W = $clog2(MAX_TLP_CELLS + 1);

  // addresses below 4 KB are added, because no piece crosses a 4 KB boundary
  localparam int unsigned PAGE_DW_W = PAGE_LOG2 - 2;

  logic [PIECE_DW_W-1:0] piece_limit_dws;
  logic [LIMIT_CELLS_W-1:0] piece_limit_cells;
  kntb_reseg_piece_t piece_q;
  kntb_reseg_piece_t load_piece;
  kntb_reseg_piece_t advance_piece;
  kntb_reseg_piece_t piece_d;
  logic [PIECE_DW_W-1:0] rest_q;
  logic [PIECE_DW_W-1:0] advance_rest;
  logic [PIECE_DW_W-1:0] rest_d;
  logic [BE_W-1:0] last_be_q;
  logic piece_en;
  logic [DATA_NEED_W-1:0] advance_data_need;
  logic [COST_W-1:0] advance_cost;
  logic [DATA_NEED_W-1:0] data_need_d;
  logic [COST_W-1:0] cost_d;

  assign piece_limit_dws   = PIECE_DW_W'(max_payload_bytes(ctl_reseg_max_payload) >> 2);
  assign piece_limit_cells = LIMIT_CELLS_W'(max_payload_bytes(ctl_reseg_max_payload) >> 6);

  // first piece, worked out when the descriptor returned
  always_comb begin
    load_piece.addr = prefetch_reseg_head.desc.addr;
    load_piece.dws = prefetch_reseg_head.first_dws;
    load_piece.first_be = prefetch_reseg_head.desc.first_be;
    load_piece.last_be = prefetch_reseg_head.first_last_be;
    load_piece.cells = prefetch_reseg_head.desc.cells;
    load_piece.num_cells = prefetch_reseg_head.first_cells;
    load_piece.last = prefetch_reseg_head.first_last;
  end

  // following piece, from registered state alone
  always_comb begin
    advance_piece = piece_q;
    advance_rest = '0;
    advance_data_need = '0;
    advance_cost = '0;
    if (SPLIT) begin
      advance_rest = (rest_q > piece_limit_dws) ? rest_q - piece_limit_dws : '0;
      advance_piece.addr[PAGE_LOG2-1:2] = piece_q.addr[PAGE_LOG2-1:2] + PAGE_DW_W'(piece_limit_dws);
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
      advance_data_need = data_credits(LEN_W'(advance_piece.dws));
      advance_cost = COST_W'({advance_piece.dws, 2'b00});
    end
  end

  always_comb begin
    if (prefetch_reseg_load) begin
      piece_d = load_piece;
      rest_d = prefetch_reseg_head.rest_dws;
      data_need_d = prefetch_reseg_head.data_need;
      cost_d = prefetch_reseg_head.cost;
    end else begin
      piece_d = advance_piece;
      rest_d = advance_rest;
      data_need_d = advance_data_need;
      cost_d = advance_cost;
    end
  end

  assign piece_en = prefetch_reseg_load || (SPLIT && sched_reseg_advance);

  logic unused_head_fields;
  assign unused_head_fields = ^{prefetch_reseg_head, sched_reseg_advance};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_q <= '0;
      rest_q <= '0;
      last_be_q <= '0;
      reseg_data_need <= '0;
      reseg_cost <= '0;
    end else if (piece_en) begin
      piece_q <= piece_d;
      rest_q <= rest_d;
      reseg_data_need <= data_need_d;
      reseg_cost <= cost_d;
      if (prefetch_reseg_load) begin
        last_be_q <= prefetch_reseg_head.desc.last_be;
      end
    end
  end

  // read span is only used for non-posted heads
  if (READ) begin : g_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reseg_read_span <= '0;
      end else if (prefetch_reseg_load) begin
        reseg_read_span <= prefetch_reseg_head.read_span;
      end
    end
  end else begin : g_no_read
    assign reseg_read_span = '0;
  end

  assign reseg_piece = piece_q;

endmodule

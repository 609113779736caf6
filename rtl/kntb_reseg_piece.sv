module kntb_reseg_piece
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter bit SPLIT = 1'b0
) (
  input logic clk,
  input logic rst_n,
  input logic [2:0] ctl_reseg_max_payload,

  input logic prefetch_reseg_load,
  input kntb_desc_t prefetch_reseg_desc,
  input logic sched_reseg_advance,

  output kntb_reseg_piece_t reseg_piece,
  output logic [DATA_NEED_W-1:0] reseg_data_need,
  output logic [COST_W-1:0] reseg_cost,
  output kntb_read_span_t reseg_read_span
);

  logic [PIECE_DW_W-1:0] payload_dws;
  logic [PIECE_DW_W-1:0] piece_limit_dws;
  logic [PIECE_DW_W-1:0] load_rest_dws;
  logic [$clog2(MAX_TLP_CELLS+1)-1:0] piece_limit_cells;
  logic has_data;
  kntb_reseg_piece_t piece_d;
  kntb_reseg_piece_t piece_q;
  logic [PIECE_DW_W-1:0] rest_d;
  logic [PIECE_DW_W-1:0] rest_q;
  logic has_data_d;
  logic has_data_q;
  logic piece_en;
  logic [DATA_NEED_W-1:0] data_need_d;
  logic [COST_W-1:0] cost_d;

  // pieces are max payload sized and start on cell boundaries
  always_comb begin
    piece_limit_dws = PIECE_DW_W'(max_payload_bytes(ctl_reseg_max_payload) >> 2);
    piece_limit_cells = ($clog2(MAX_TLP_CELLS + 1))'(max_payload_bytes(ctl_reseg_max_payload) >> 6);
    payload_dws = length_dws(prefetch_reseg_desc.length);
    has_data = tlp_has_data(prefetch_reseg_desc.tlp_type);
    load_rest_dws = (SPLIT && (payload_dws > piece_limit_dws)) ? payload_dws - piece_limit_dws : '0;
  end

  always_comb begin
    piece_d = piece_q;
    rest_d = rest_q;
    has_data_d = has_data_q;

    if (prefetch_reseg_load) begin
      has_data_d = has_data;
      rest_d = load_rest_dws;
      piece_d.addr = prefetch_reseg_desc.addr;
      piece_d.dws = (load_rest_dws != '0) ? piece_limit_dws : payload_dws;
      piece_d.first_be = prefetch_reseg_desc.first_be;
      piece_d.last_be = (load_rest_dws != '0) ? 4'hf : prefetch_reseg_desc.last_be;
      piece_d.cells = prefetch_reseg_desc.cells;
      piece_d.num_cells = has_data ? dws_cells(piece_d.dws) : '0;
      piece_d.last = (load_rest_dws == '0);
    end else if (sched_reseg_advance) begin
      rest_d = (rest_q > piece_limit_dws) ? rest_q - piece_limit_dws : '0;
      piece_d.addr = piece_q.addr + (ADDR_W - 2)'(piece_limit_dws);
      piece_d.dws = (rest_q > piece_limit_dws) ? piece_limit_dws : rest_q;
      piece_d.last = (rest_q <= piece_limit_dws);
      piece_d.num_cells = dws_cells(piece_d.dws);
      piece_d.cells = piece_q.cells >> (CELL_W * piece_limit_cells);

      // a one-dw last piece carries the original last enables in first_be
      if (piece_d.last && (piece_d.dws == PIECE_DW_W'(1))) begin
        piece_d.first_be = prefetch_reseg_desc.last_be;
        piece_d.last_be  = 4'h0;
      end else begin
        piece_d.first_be = 4'hf;
        piece_d.last_be  = piece_d.last ? prefetch_reseg_desc.last_be : 4'hf;
      end
    end
  end

  assign piece_en = prefetch_reseg_load || sched_reseg_advance;

  logic unused_desc_fields;
  assign unused_desc_fields = ^prefetch_reseg_desc;

  // credit need and cost are registered so the grant loop only subtracts
  assign data_need_d = has_data_d ? data_credits(LEN_W'(piece_d.dws)) : '0;
  assign cost_d = has_data_d ? COST_W'({piece_d.dws, 2'b00}) : HEADER_ONLY_COST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_q <= '0;
      rest_q <= '0;
      has_data_q <= 1'b0;
      reseg_data_need <= '0;
      reseg_cost <= '0;
    end else if (piece_en) begin
      piece_q <= piece_d;
      rest_q <= rest_d;
      has_data_q <= has_data_d;
      reseg_data_need <= data_need_d;
      reseg_cost <= cost_d;
    end
  end

  // read span is only used for non-posted heads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reseg_read_span <= '0;
    end else if (prefetch_reseg_load) begin
      reseg_read_span <= read_span(
          prefetch_reseg_desc.addr[LA_W-1:2],
          prefetch_reseg_desc.length,
          prefetch_reseg_desc.first_be,
          prefetch_reseg_desc.last_be
      );
    end
  end

  assign reseg_piece = piece_q;

endmodule

module sched_split_harness
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic load_req,
  input logic advance_req,
  input logic pop_req,
  input logic [PAGE_DW_W-1:0] start_dw,
  input logic [LEN_W-1:0] length,
  input logic [BE_W-1:0] first_be,
  input logic [BE_W-1:0] last_be,
  input logic [2:0] max_read
);

  logic [1:0] reset_count = '0;
  logic rst_n;
  logic [2:0] max_read_q;
  logic [2:0] max_read_now;
  logic [PIECE_DW_W-1:0] read_dws;
  logic legal;
  logic load;
  logic advance;
  logic active_q;
  logic [PIECE_DW_W-1:0] cursor_q;
  logic [PIECE_DW_W-1:0] start_q;
  logic [PIECE_DW_W-1:0] end_q;
  logic [PIECE_DW_W-1:0] size_dws;
  logic [PIECE_DW_W-1:0] piece_end;
  kntb_desc_t desc;
  kntb_head_t head;
  kntb_reseg_piece_t piece;
  logic [DATA_NEED_W-1:0] data_need;
  logic [COST_W-1:0] cost;
  kntb_read_span_t read_span;
  logic hold;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end
  assign rst_n = (reset_count == 2'd3);

  // any read within one 4 KB page, with a max read request size held while
  // the read is in the piece register
  assign read_dws = length_dws(length);
  assign legal = (max_read <= 3'd5) && ({1'b0, start_dw} + read_dws <= PIECE_DW_W'(1024));
  assign load = rst_n && load_req && legal && !active_q;
  assign advance = rst_n && advance_req && active_q && !hold && !piece.last;
  assign max_read_now = load ? max_read : max_read_q;
  assign size_dws = PIECE_DW_W'(max_read_bytes(max_read_q) >> 2);

  always_comb begin
    desc = '0;
    desc.tlp_type = TLP_MRD;
    desc.addr[PAGE_LOG2-1:2] = start_dw;
    desc.length = length;
    desc.first_be = first_be;
    desc.last_be = last_be;
    head = head_info('0, desc, 3'd0, 1'b0);
  end

  kntb_reseg_piece #(
      .CLASS(CLS_NP)
  ) u_piece (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctl_reseg_max_payload(3'd0),
    .ctl_reseg_max_read   (max_read_now),
    .ctl_reseg_rcb_128    (1'b0),
    .prefetch_reseg_load  (load),
    .prefetch_reseg_head  (head),
    .sched_reseg_advance  (advance),
    .reseg_piece          (piece),
    .reseg_data_need      (data_need),
    .reseg_cost           (cost),
    .reseg_read_span      (read_span),
    .reseg_hold           (hold)
  );

  // where the next sub-request must start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      cursor_q <= '0;
      start_q <= '0;
      end_q <= '0;
      max_read_q <= '0;
    end else if (load) begin
      active_q <= 1'b1;
      cursor_q <= {1'b0, start_dw};
      start_q <= {1'b0, start_dw};
      end_q <= {1'b0, start_dw} + read_dws;
      max_read_q <= max_read;
    end else if (advance) begin
      cursor_q <= cursor_q + piece.dws;
    end else if (active_q && !hold && pop_req && piece.last) begin
      active_q <= 1'b0;
    end
  end

  assign piece_end = cursor_q + piece.dws;

  // Sub-requests follow each other without gap or overlap, none exceeds the
  // size, every one but the last ends on a multiple of it, the last ends with
  // the read, and only later ones reserve cells for their completions.
  always_comb begin
    if (rst_n && active_q && !hold) begin
      assert ({1'b0, piece.addr[PAGE_LOG2-1:2]} == cursor_q);
      assert (piece.dws != '0);
      assert (piece.dws <= size_dws);
      assert ((end_q - start_q > size_dws) ? !(piece.chain_first && piece.last) :
              (piece.chain_first && piece.last));
      assert (piece.last == (piece_end == end_q));
      assert (piece.last || ((piece_end & (size_dws - PIECE_DW_W'(1))) == '0));
      assert (piece_end <= end_q);
      assert (piece.chain_first == (cursor_q == start_q));
      assert (piece.chain_first ? (piece.reserve_cells == '0) :
              (piece.reserve_cells == CELL_CNT_W'((piece.dws + PIECE_DW_W'(15)) >> 4)));
      assert (data_need == '0);
      assert (cost == HEADER_ONLY_COST);
    end
  end

  logic unused;
  assign unused = ^read_span;

endmodule

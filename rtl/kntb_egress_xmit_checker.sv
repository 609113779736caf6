// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_egress_xmit_checker
  import kntb_pkg::*;
  import kntb_egress_xmit_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic sched_xmit_valid,
    input kntb_piece_t sched_xmit_piece,
    input logic xmit_sched_ready,

    input logic [NUM_PORTS-1:0] egr_cbuf_cell_rd_req,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_cell_rd_tag,
    input logic [NUM_PORTS-1:0] cbuf_egr_cell_rd_gnt,
    input logic [NUM_PORTS-1:0] cbuf_egr_cell_valid,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_cell_tag,
    input logic [NUM_PORTS-1:0] egr_cbuf_desc_free_valid,
    input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_desc_free_lead,

    input logic ntb_ctl_tx_valid,
    input kntb_beat_t ntb_ctl_tx_data,
    input logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
    input kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
    input logic ctl_ntb_tx_ready,

    input logic [PIECE_W:0] piece_count,
    input kntb_cell_seq_t alloc_seq,
    input kntb_cell_seq_t pack_free_seq,
    input logic [LEN_W:0] piece_halves_wide,
    input logic [TLP_CELL_CNT_W-1:0] piece_cells,

    input logic [NUM_PORTS-1:0] return_valid_q,
    input kntb_piece_idx_t [NUM_PORTS-1:0] return_piece_q,
    input logic [NUM_PORTS-1:0][STAGE_CELLS-1:0][CELL_DWS-1:0] return_write,
    input logic [STAGE_CELLS-1:0][PIECE_W-1:0] stage_owner
);

  localparam int unsigned ORDER_DEPTH = 32;
  localparam int unsigned ORDER_W = 5;

  logic piece_accept;
  logic beat_taken;
  logic [STAGE_CELLS-1:0] slot_busy;
  logic [STAGE_CELLS-1:0] slot_waiting;
  logic [STAGE_CELLS-1:0] slot_released;
  logic [STAGE_CELLS-1:0] slot_held;
  kntb_cell_seq_t free_seq_prev;
  logic [NUM_PORTS-1:0][15:0] cells_pushed;
  logic [NUM_PORTS-1:0][15:0] cells_granted;
  logic [NUM_PORTS-1:0][15:0] frees_expected;
  logic [NUM_PORTS-1:0][15:0] frees_seen;
  logic [NUM_PORTS-1:0][15:0] partials_expected;
  logic [NUM_PORTS-1:0][15:0] partials_seen;
  logic [4:0] queue_empty_run;
  kntb_tlp_hdr_t order_mem[ORDER_DEPTH];
  logic [ORDER_W-1:0] order_wr_ptr;
  logic [ORDER_W-1:0] order_rd_ptr;
  logic [HALF_CNT_W-1:0] tx_halves_left;
  logic [HALF_CNT_W-1:0] tx_left_after_low;
  logic [HALF_CNT_W-1:0] tx_left_after_high;
  kntb_tlp_hdr_t order_low_hdr;
  kntb_tlp_hdr_t order_high_hdr;
  logic [LEN_W:0] shape_dws;
  logic [LEN_W+1:0] shape_tail_end;
  logic [LEN_W+1:0] shape_cells_needed;

  assign piece_accept = sched_xmit_valid && xmit_sched_ready;
  assign beat_taken   = ntb_ctl_tx_valid && ctl_ntb_tx_ready;

  function automatic logic [HALF_CNT_W-1:0] tlp_halves(input kntb_tlp_type_e tlp_type,
                                                       input logic [LEN_W-1:0] length);
    logic [LEN_W:0] dws;
    dws = (length == '0) ? (LEN_W + 1)'(1024) : {1'b0, length};
    return tlp_has_data(tlp_type) ? HALF_CNT_W'((dws + (LEN_W + 1)'(7)) >> 3) : HALF_CNT_W'(1);
  endfunction

  function automatic logic same_tlp(input kntb_tlp_hdr_t sent, input kntb_tlp_hdr_t taken);
    kntb_tlp_hdr_t masked;
    masked = sent;
    masked.poisoned = taken.poisoned;
    return (masked == taken) && (taken.poisoned || !sent.poisoned);
  endfunction

  // handshakes
  a_sched_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_xmit_valid && !xmit_sched_ready |=> sched_xmit_valid && $stable(
      sched_xmit_piece
  ));

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ntb_ctl_tx_valid && !ctl_ntb_tx_ready |=> ntb_ctl_tx_valid && $stable(
      ntb_ctl_tx_data
  ) && $stable(
      ntb_ctl_tx_sop
  ) && $stable(
      ntb_ctl_tx_hdr
  ));

  // piece contents
  a_internal_inline :
  assert property (@(posedge clk) disable iff (!rst_n)
    piece_accept && sched_xmit_piece.internal |->
      sched_xmit_piece.num_cells == '0 && sched_xmit_piece.hdr.length <= LEN_W'(2));

  a_peer_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    piece_accept && !sched_xmit_piece.internal |-> sched_xmit_piece.source != PORT_W'(PORT));

  // cells of a piece
  assign shape_dws = length_dws(sched_xmit_piece.hdr.length);
  assign shape_tail_end = (LEN_W + 2)'(sched_xmit_piece.first_dw) +
      (LEN_W + 2)'(sched_xmit_piece.join_dws);
  assign shape_cells_needed = (sched_xmit_piece.join_cells == '0) ?
      ((LEN_W + 2)'(sched_xmit_piece.first_dw) + (LEN_W + 2)'(shape_dws) + (LEN_W + 2)'(15)) >> 4 :
      (LEN_W + 2)'(sched_xmit_piece.join_cells) +
      (((LEN_W + 2)'(shape_dws) - (LEN_W + 2)'(sched_xmit_piece.join_dws) + (LEN_W + 2)'(15)) >> 4);

  a_cells_cover_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    piece_accept && !sched_xmit_piece.internal && tlp_has_data(
      sched_xmit_piece.hdr.tlp_type
  ) |-> (LEN_W + 2)'(piece_cells) == shape_cells_needed && piece_halves_wide != '0);

  a_join_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    piece_accept && (sched_xmit_piece.join_cells != '0) |->
      sched_xmit_piece.join_dws != '0 &&
      (LEN_W + 1)'(sched_xmit_piece.join_dws) <= shape_dws &&
      shape_tail_end <= (LEN_W + 2)'({sched_xmit_piece.join_cells, 4'b0000}) &&
      shape_tail_end + (LEN_W + 2)'(16) > (LEN_W + 2)'({sched_xmit_piece.join_cells, 4'b0000}));

  a_aligned_without_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    piece_accept && (sched_xmit_piece.internal || !tlp_has_data(
      sched_xmit_piece.hdr.tlp_type
  )) |-> sched_xmit_piece.first_dw == '0 && sched_xmit_piece.join_cells == '0);

  a_piece_cells_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    piece_accept |-> piece_cells <= TLP_CELL_CNT_W'(MAX_TLP_CELLS));

  a_no_data_no_cells :
  assert property (@(posedge clk) disable iff (!rst_n) piece_accept && !tlp_has_data(
      sched_xmit_piece.hdr.tlp_type
  ) |-> piece_cells == '0);

  // staging never overflows
  a_piece_count :
  assert property (@(posedge clk) disable iff (!rst_n) piece_count <= (PIECE_W + 1)'(PIECE_DEPTH));

  a_reserve_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    CELL_SEQ_W'(alloc_seq - pack_free_seq) <= CELL_SEQ_W'(RESERVE_LIMIT));

  // staging slot model: busy from grant until sent, waiting from grant until data
  always_comb begin
    for (int slot = 0; slot < STAGE_CELLS; slot++) begin
      logic [STAGE_W-1:0] offset;
      offset = STAGE_W'(slot) - free_seq_prev[STAGE_W-1:0];
      slot_released[slot] = CELL_SEQ_W'(offset) < CELL_SEQ_W'(pack_free_seq - free_seq_prev);
    end
  end

  assign slot_held = slot_busy & ~slot_released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= '0;
      slot_waiting <= '0;
      free_seq_prev <= '0;
    end else begin
      free_seq_prev <= pack_free_seq;
      slot_busy <= slot_held;
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (cbuf_egr_cell_rd_gnt[source]) begin
          slot_busy[egr_cbuf_cell_rd_tag[source][STAGE_W-1:0]] <= 1'b1;
          slot_waiting[egr_cbuf_cell_rd_tag[source][STAGE_W-1:0]] <= 1'b1;
        end
        if (cbuf_egr_cell_valid[source]) begin
          slot_waiting[cbuf_egr_cell_tag[source][STAGE_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_empty_run <= '0;
    end else if (piece_count != '0) begin
      queue_empty_run <= '0;
    end else if (queue_empty_run != 5'd16) begin
      queue_empty_run <= queue_empty_run + 1'b1;
    end
  end

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    a_gnt_has_req :
    assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_egr_cell_rd_gnt[source] |-> egr_cbuf_cell_rd_req[source]);

    a_read_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_egr_cell_rd_gnt[source] |-> !slot_held[egr_cbuf_cell_rd_tag[source][STAGE_W-1:0]]);

    // a rotated cell only writes slots read for its own piece
    for (genvar slot = 0; slot < STAGE_CELLS; slot++) begin : g_slot
      a_write_own_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
        return_write[source][slot] != '0 |->
          return_valid_q[source] && stage_owner[slot] == return_piece_q[source]);
    end

    a_return_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_egr_cell_valid[source] |-> slot_waiting[cbuf_egr_cell_tag[source][STAGE_W-1:0]]);

    if (source == PORT) begin : g_own
      a_no_own_port :
      assert property (@(posedge clk) disable iff (!rst_n)
        !egr_cbuf_cell_rd_req[source] && !egr_cbuf_desc_free_valid[source]);
    end

    for (genvar other = source + 1; other < NUM_PORTS; other++) begin : g_other
      a_distinct_slots :
      assert property (@(posedge clk) disable iff (!rst_n)
        cbuf_egr_cell_rd_gnt[source] && cbuf_egr_cell_rd_gnt[other] |->
          egr_cbuf_cell_rd_tag[source] != egr_cbuf_cell_rd_tag[other]);
    end

    // every cell read exactly once
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cells_pushed[source]  <= '0;
        cells_granted[source] <= '0;
      end else begin
        cells_pushed[source] <= cells_pushed[source] + ((piece_accept &&
            (sched_xmit_piece.source == PORT_W'(source))) ? 16'(piece_cells) : 16'd0);
        cells_granted[source] <= cells_granted[source] + 16'(cbuf_egr_cell_rd_gnt[source]);
      end
    end

    // one free per last piece of a peer and per joined tail
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frees_expected[source] <= '0;
        frees_seen[source] <= '0;
      end else begin
        frees_expected[source] <= frees_expected[source] + 16'(piece_accept &&
            sched_xmit_piece.last_piece && !sched_xmit_piece.internal &&
            (sched_xmit_piece.source == PORT_W'(source))) + 16'(piece_accept &&
            sched_xmit_piece.join_free && !sched_xmit_piece.internal &&
            (sched_xmit_piece.source == PORT_W'(source)));
        frees_seen[source] <= frees_seen[source] + 16'(egr_cbuf_desc_free_valid[source] &&
            egr_cbuf_desc_free_lead[source] == '0);
      end
    end

    // one partial free per piece that names leading cells, never with cells or for its own port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        partials_expected[source] <= '0;
        partials_seen[source] <= '0;
      end else begin
        partials_expected[source] <= partials_expected[source] + 16'(piece_accept &&
            (sched_xmit_piece.lead_cells != '0) && !sched_xmit_piece.internal &&
            (sched_xmit_piece.source == PORT_W'(source)));
        partials_seen[source] <= partials_seen[source] + 16'(egr_cbuf_desc_free_valid[source] &&
            egr_cbuf_desc_free_lead[source] != '0);
      end
    end

    a_partials_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      16'(partials_expected[source] - partials_seen[source]) <= 16'(PIECE_DEPTH));

    a_partial_only_lead :
    assert property (@(posedge clk) disable iff (!rst_n)
      egr_cbuf_desc_free_valid[source] && egr_cbuf_desc_free_lead[source] != '0 |->
        source != PORT && egr_cbuf_desc_free_lead[source] < TLP_CELL_CNT_W'(MAX_TLP_CELLS));

    a_partial_piece :
    assert property (@(posedge clk) disable iff (!rst_n)
      piece_accept && (sched_xmit_piece.lead_cells != '0) |->
        !sched_xmit_piece.last_piece && !sched_xmit_piece.internal && sched_xmit_piece.num_cells != '0);

    a_frees_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      16'(frees_expected[source] - frees_seen[source]) <= 16'(PIECE_DEPTH));

    // a free waits for the buffer to take the reads before it, so it can
    // trail its piece by a few cycles
    a_frees_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_empty_run == 5'd16 && piece_count == '0 |-> frees_expected[source] == frees_seen[source]);

    a_partials_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_empty_run == 5'd16 && piece_count == '0 |->
        partials_expected[source] == partials_seen[source]);

    a_reads_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      16'(cells_pushed[source] - cells_granted[source]) <= 16'(RESERVE_LIMIT));

    a_reads_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
      piece_count == '0 |-> cells_pushed[source] == cells_granted[source]);
  end

  // pieces leave in order
  always_ff @(posedge clk) begin
    if (piece_accept) begin
      order_mem[order_wr_ptr] <= sched_xmit_piece.hdr;
    end
  end

  assign order_low_hdr  = order_mem[order_rd_ptr];
  assign order_high_hdr = order_mem[ORDER_W'(order_rd_ptr+ORDER_W'(ntb_ctl_tx_sop[0]))];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_ptr <= '0;
      order_rd_ptr <= '0;
    end else begin
      if (piece_accept) begin
        order_wr_ptr <= order_wr_ptr + 1'b1;
      end
      if (beat_taken) begin
        order_rd_ptr <= order_rd_ptr + ORDER_W'(ntb_ctl_tx_sop[0]) + ORDER_W'(ntb_ctl_tx_sop[1]);
      end
    end
  end

  a_order_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_taken && ntb_ctl_tx_sop[0] |->
      order_rd_ptr != order_wr_ptr && same_tlp(
      order_low_hdr, ntb_ctl_tx_hdr[0]
  ));

  a_order_high :
  assert property (@(posedge clk) disable iff (!rst_n) beat_taken && ntb_ctl_tx_sop[1] |-> same_tlp(
      order_high_hdr, ntb_ctl_tx_hdr[1]
  ));

  // beat format
  always_comb begin
    tx_left_after_low = tx_halves_left;
    if (ntb_ctl_tx_sop[0]) begin
      tx_left_after_low = tlp_halves(ntb_ctl_tx_hdr[0].tlp_type, ntb_ctl_tx_hdr[0].length) - 1'b1;
    end else if (tx_halves_left != '0) begin
      tx_left_after_low = tx_halves_left - 1'b1;
    end
    tx_left_after_high = tx_left_after_low;
    if (ntb_ctl_tx_sop[1]) begin
      tx_left_after_high = tlp_halves(ntb_ctl_tx_hdr[1].tlp_type, ntb_ctl_tx_hdr[1].length) - 1'b1;
    end else if (tx_left_after_low != '0) begin
      tx_left_after_high = tx_left_after_low - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_halves_left <= '0;
    end else if (beat_taken) begin
      tx_halves_left <= tx_left_after_high;
    end
  end

  a_sop_low_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ntb_ctl_tx_valid && ntb_ctl_tx_sop[0] |-> tx_halves_left == '0);

  a_sop_high_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ntb_ctl_tx_valid && ntb_ctl_tx_sop[1] |-> tx_left_after_low == '0);

  a_beat_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    ntb_ctl_tx_valid |-> ntb_ctl_tx_sop[0] || tx_halves_left != '0);

  a_payload_within_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    ntb_ctl_tx_valid && ntb_ctl_tx_sop[0] |-> tlp_halves(
      ntb_ctl_tx_hdr[0].tlp_type, ntb_ctl_tx_hdr[0].length
  ) != '0);

endmodule

bind kntb_egress_xmit kntb_egress_xmit_checker #(
    .PORT(PORT)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sched_xmit_valid        (sched_xmit_valid),
    .sched_xmit_piece        (sched_xmit_piece),
    .xmit_sched_ready        (xmit_sched_ready),
    .egr_cbuf_cell_rd_req    (egr_cbuf_rd_valid),
    .egr_cbuf_cell_rd_tag    (egr_cbuf_rd_tag),
    .cbuf_egr_cell_rd_gnt    (egr_cbuf_rd_valid),
    .cbuf_egr_cell_valid     (cbuf_egr_rd_valid),
    .cbuf_egr_cell_tag       (cbuf_egr_rd_tag),
    .egr_cbuf_desc_free_valid(egr_cbuf_free_valid),
    .egr_cbuf_desc_free_lead (egr_cbuf_free_lead),
    .ntb_ctl_tx_valid        (ntb_ctl_tx_valid),
    .ntb_ctl_tx_data         (ntb_ctl_tx_data),
    .ntb_ctl_tx_sop          (ntb_ctl_tx_sop),
    .ntb_ctl_tx_hdr          (ntb_ctl_tx_hdr),
    .ctl_ntb_tx_ready        (ctl_ntb_tx_ready),
    .piece_count             (piece_count),
    .alloc_seq               (alloc_seq),
    .pack_free_seq           (pack_free_seq),
    .piece_halves_wide       (piece_halves_wide),
    .piece_cells             (piece_cells),
    .return_valid_q          (return_valid_q),
    .return_piece_q          (return_piece_q),
    .return_write            (return_write),
    .stage_owner             (stage_owner)
);

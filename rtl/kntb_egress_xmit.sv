module kntb_egress_xmit
  import kntb_pkg::*;
  import kntb_egress_xmit_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic sched_xmit_valid,
    // the class is for the scheduler side only
    /* verilator lint_off UNUSEDSIGNAL */
    input kntb_piece_t sched_xmit_piece,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic xmit_sched_ready,

    output logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
    output kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr,
    output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_credit,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_valid,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag,
    input kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable,
    output logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
    output kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
    output logic [NUM_PORTS-1:0] egr_cbuf_free_answer,

    output logic ntb_ctl_tx_valid,
    output kntb_beat_t ntb_ctl_tx_data,
    output logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
    output kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
    input logic ctl_ntb_tx_ready,

    output kntb_err_event_t xmit_regs_err
);

  // piece queue
  kntb_staged_piece_t piece_mem[PIECE_DEPTH];
  logic [PIECE_DEPTH-1:0][TLP_CELL_CNT_W-1:0] piece_pending;
  logic [PIECE_DEPTH-1:0] piece_ecc;
  kntb_piece_idx_t piece_wr_ptr;
  kntb_piece_idx_t piece_rd_ptr;
  logic [PIECE_W:0] piece_count;
  kntb_cell_seq_t alloc_seq;

  // staging buffer, kept as two half arrays of 4,096 bits
  logic [STAGE_CELLS-1:0][HALF_W-1:0] stage_low;
  logic [STAGE_CELLS-1:0][HALF_W-1:0] stage_high;
  logic [STAGE_CELLS-1:0][PIECE_W-1:0] stage_owner;

  logic piece_accept;
  logic piece_internal;
  logic [TLP_CELL_CNT_W-1:0] piece_cells;
  logic [LEN_W:0] piece_dws;
  // a piece holds at most 512 bytes, so the upper bits of the half count
  // are never set and only the bound checker reads them
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEN_W:0] piece_halves_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic piece_has_payload;
  logic [2:0] piece_tail_dws;
  logic [HALF_DWS-1:0] piece_last_keep;
  logic piece_free_desc;
  logic piece_read;
  kntb_staged_piece_t piece_entry;
  kntb_read_job_t piece_job;
  kntb_cell_seq_t reserve_distance;
  logic [NUM_PORTS-1:0] reader_full;
  kntb_piece_idx_t [NUM_PORTS-1:0] reader_piece;
  logic [NUM_PORTS-1:0] return_valid;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] return_tag;
  kntb_beat_t [NUM_PORTS-1:0] return_data;
  logic [NUM_PORTS-1:0] return_uncorrectable;
  logic [STAGE_W-1:0] return_slot[NUM_PORTS];
  kntb_piece_idx_t return_piece[NUM_PORTS];
  logic [PIECE_DEPTH-1:0] piece_return;
  logic [PIECE_DEPTH-1:0] piece_return_ecc;

  logic [1:0] pack_pop;
  kntb_cell_seq_t pack_free_seq;
  kntb_piece_idx_t piece_next_ptr;
  kntb_staged_piece_t pack_head;
  kntb_staged_piece_t pack_next;

  // acceptance
  assign reserve_distance = alloc_seq - pack_free_seq;
  assign xmit_sched_ready = (piece_count != (PIECE_W + 1)'(PIECE_DEPTH)) &&
      (reserve_distance <= CELL_SEQ_W'(RESERVE_LIMIT - MAX_TLP_CELLS)) && !(|reader_full);
  assign piece_accept = sched_xmit_valid && xmit_sched_ready;

  assign piece_internal = sched_xmit_piece.internal;
  assign piece_cells = piece_internal ? '0 : sched_xmit_piece.num_cells;
  assign piece_dws = length_dws(
      sched_xmit_piece.hdr.length);
  assign piece_halves_wide = (tlp_has_data(
      sched_xmit_piece.hdr.tlp_type
  ) && !piece_internal) ? (piece_dws + (LEN_W + 1)'(7)) >> 3 : (LEN_W + 1)'(1);
  assign piece_free_desc = sched_xmit_piece.last_piece && !piece_internal;

  // payload dws in the last half, zero meaning all eight
  assign piece_has_payload = tlp_has_data(sched_xmit_piece.hdr.tlp_type);
  assign piece_tail_dws = piece_dws[2:0];
  assign piece_last_keep = !piece_has_payload ? '0 :
      (piece_tail_dws == '0) ? '1 : HALF_DWS'((HALF_DWS'(1) << piece_tail_dws) - 1'b1);
  assign piece_read = !piece_internal && ((piece_cells != '0) || sched_xmit_piece.last_piece);

  always_comb begin
    piece_entry.hdr = sched_xmit_piece.hdr;
    piece_entry.internal = piece_internal;
    piece_entry.inline_data = sched_xmit_piece.inline_data;
    piece_entry.halves = HALF_CNT_W'(piece_halves_wide);
    piece_entry.last_keep = piece_last_keep;
    piece_entry.base = alloc_seq;
    piece_entry.limit = alloc_seq + CELL_SEQ_W'(piece_cells);

    piece_job.cells = sched_xmit_piece.cells;
    piece_job.num_cells = piece_cells;
    piece_job.base = alloc_seq;
    piece_job.piece = piece_wr_ptr;
    piece_job.free_desc = piece_free_desc;
    piece_job.desc_idx = sched_xmit_piece.desc_idx;
  end

  always_ff @(posedge clk) begin
    if (piece_accept) begin
      piece_mem[piece_wr_ptr] <= piece_entry;
    end
  end

  // cell readers, one per peer buffer
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    if (source == PORT) begin : g_own
      assign reader_full[source] = 1'b0;
      assign reader_piece[source] = '0;
      assign egr_cbuf_rd_valid[source] = 1'b0;
      assign egr_cbuf_rd_ptr[source] = '0;
      assign egr_cbuf_rd_tag[source] = '0;
      assign egr_cbuf_free_valid[source] = 1'b0;
      assign egr_cbuf_free_idx[source] = '0;
      assign egr_cbuf_free_answer[source] = 1'b0;
      assign return_valid[source] = 1'b0;
      assign return_tag[source] = '0;
      assign return_data[source] = '0;
      assign return_uncorrectable[source] = 1'b0;

      logic unused_own;
      assign unused_own = ^{cbuf_egr_rd_credit[source],
                            cbuf_egr_rd_valid[source],
                            cbuf_egr_rd_tag[source],
                            cbuf_egr_rd_data[source],
                            cbuf_egr_rd_uncorrectable[source]};
    end else begin : g_peer
      logic reader_push;

      assign reader_push = piece_accept && piece_read && (sched_xmit_piece.source == PORT_W'(source));

      kntb_egress_xmit_reader u_reader (
          .clk                          (clk),
          .rst_n                        (rst_n),
          .xmit_reader_push_valid       (reader_push),
          .xmit_reader_push_job         (piece_job),
          .reader_xmit_full             (reader_full[source]),
          .pack_reader_free_seq         (pack_free_seq),
          .egr_cbuf_rd_valid            (egr_cbuf_rd_valid[source]),
          .egr_cbuf_rd_ptr              (egr_cbuf_rd_ptr[source]),
          .egr_cbuf_rd_tag              (egr_cbuf_rd_tag[source]),
          .reader_xmit_rd_piece         (reader_piece[source]),
          .cbuf_egr_rd_credit           (cbuf_egr_rd_credit[source]),
          .cbuf_egr_rd_valid            (cbuf_egr_rd_valid[source]),
          .cbuf_egr_rd_tag              (cbuf_egr_rd_tag[source]),
          .cbuf_egr_rd_data             (cbuf_egr_rd_data[source]),
          .cbuf_egr_rd_uncorrectable    (cbuf_egr_rd_uncorrectable[source]),
          .reader_xmit_ret_valid        (return_valid[source]),
          .reader_xmit_ret_tag          (return_tag[source]),
          .reader_xmit_ret_data         (return_data[source]),
          .reader_xmit_ret_uncorrectable(return_uncorrectable[source]),
          .egr_cbuf_free_valid          (egr_cbuf_free_valid[source]),
          .egr_cbuf_free_idx            (egr_cbuf_free_idx[source]),
          .egr_cbuf_free_answer         (egr_cbuf_free_answer[source])
      );
    end
  end

  // cell returns
  always_comb begin
    piece_return = '0;
    piece_return_ecc = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      return_slot[source]  = return_tag[source][STAGE_W-1:0];
      return_piece[source] = stage_owner[return_slot[source]];
      if (return_valid[source]) begin
        piece_return[return_piece[source]] = 1'b1;
        piece_return_ecc[return_piece[source]] = return_uncorrectable[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (return_valid[source]) begin
        stage_low[return_slot[source]]  <= return_data[source][HALF_W-1:0];
        stage_high[return_slot[source]] <= return_data[source][DATA_W-1:HALF_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_owner <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (egr_cbuf_rd_valid[source]) begin
          stage_owner[egr_cbuf_rd_tag[source][STAGE_W-1:0]] <= reader_piece[source];
        end
      end
    end
  end

  // arrival count and poison of every queued piece
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_pending <= '0;
      piece_ecc <= '0;
    end else begin
      for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
        if (piece_accept && (piece_wr_ptr == PIECE_W'(entry))) begin
          piece_pending[entry] <= piece_cells;
          piece_ecc[entry] <= 1'b0;
        end else if (piece_return[entry]) begin
          piece_pending[entry] <= piece_pending[entry] - 1'b1;
          piece_ecc[entry] <= piece_ecc[entry] || piece_return_ecc[entry];
        end
      end
    end
  end

  // queue pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_wr_ptr <= '0;
      piece_rd_ptr <= '0;
      piece_count <= '0;
      alloc_seq <= '0;
    end else begin
      if (piece_accept) begin
        piece_wr_ptr <= piece_wr_ptr + 1'b1;
        alloc_seq <= piece_entry.limit;
      end
      piece_rd_ptr <= piece_rd_ptr + PIECE_W'(pack_pop);
      piece_count  <= piece_count + (PIECE_W + 1)'(piece_accept) - (PIECE_W + 1)'(pack_pop);
    end
  end

  // oldest two pieces, with the poison of their cells merged in
  assign piece_next_ptr = piece_rd_ptr + 1'b1;

  always_comb begin
    pack_head = piece_mem[piece_rd_ptr];
    pack_head.hdr.poisoned = pack_head.hdr.poisoned || piece_ecc[piece_rd_ptr];
    pack_next = piece_mem[piece_next_ptr];
    pack_next.hdr.poisoned = pack_next.hdr.poisoned || piece_ecc[piece_next_ptr];
  end

  kntb_txpack u_txpack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .xmit_pack_head_valid(piece_count != '0),
      .xmit_pack_head_ready(piece_pending[piece_rd_ptr] == '0),
      .xmit_pack_head_ecc  (piece_ecc[piece_rd_ptr]),
      .xmit_pack_head      (pack_head),
      .xmit_pack_next_valid(piece_count > (PIECE_W + 1)'(1)),
      .xmit_pack_next_ready(piece_pending[piece_next_ptr] == '0),
      .xmit_pack_next_ecc  (piece_ecc[piece_next_ptr]),
      .xmit_pack_next      (pack_next),
      .pack_xmit_pop       (pack_pop),
      .pack_xmit_free_seq  (pack_free_seq),
      .xmit_pack_stage_low (stage_low),
      .xmit_pack_stage_high(stage_high),
      .ntb_ctl_tx_valid    (ntb_ctl_tx_valid),
      .ntb_ctl_tx_data     (ntb_ctl_tx_data),
      .ntb_ctl_tx_sop      (ntb_ctl_tx_sop),
      .ntb_ctl_tx_hdr      (ntb_ctl_tx_hdr),
      .ctl_ntb_tx_ready    (ctl_ntb_tx_ready),
      .pack_regs_err       (xmit_regs_err)
  );

endmodule

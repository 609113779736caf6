module kntb_egress_xmit
  import kntb_pkg::*;
  import kntb_egress_xmit_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic sched_xmit_valid,
    // the class is for the scheduler side
    /* verilator lint_off UNUSEDSIGNAL */
    input kntb_piece_t sched_xmit_piece,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic xmit_sched_ready,

    output logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
    output kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr,
    output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
    output logic [NUM_PORTS-1:0] egr_cbuf_rd_keep,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_credit,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_valid,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag,
    input kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data,
    input logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable,
    output logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
    output kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
    output logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
    output logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
    output logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead,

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
  logic [PIECE_DEPTH-1:0][TLP_CELL_CNT_W-1:0] pending_next;
  logic [PIECE_DEPTH-1:0] ecc_next;
  logic [PIECE_DEPTH-1:0] ready_next;
  logic head_ready_q;
  logic head_ecc_q;
  logic next_ready_q;
  logic next_ecc_q;
  kntb_piece_idx_t piece_wr_ptr;
  kntb_piece_idx_t piece_rd_ptr;
  logic [PIECE_W:0] piece_count;
  kntb_cell_seq_t alloc_seq;

  // staging buffer, kept as two half arrays of 4,096 bits
  logic [STAGE_CELLS-1:0][HALF_W-1:0] stage_low;
  logic [STAGE_CELLS-1:0][HALF_W-1:0] stage_high;
  logic [STAGE_CELLS-1:0][PIECE_W-1:0] stage_owner;
  kntb_cell_place_t [STAGE_CELLS-1:0] stage_place;
  kntb_piece_shape_t [PIECE_DEPTH-1:0] piece_shape;

  logic piece_accept;
  logic piece_offer;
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
  logic [DW_POS_W-1:0] piece_end_dw;
  logic piece_own_cells;
  logic piece_keep_last;
  logic piece_read;
  kntb_staged_piece_t piece_entry;
  kntb_read_job_t piece_job;
  kntb_cell_seq_t reserve_distance;
  logic [NUM_PORTS-1:0] reader_full;
  kntb_piece_idx_t [NUM_PORTS-1:0] reader_piece;
  kntb_piece_shape_t piece_shape_entry;
  logic [NUM_PORTS-1:0] read_granted;
  kntb_cell_place_t [NUM_PORTS-1:0] read_place;
  logic [NUM_PORTS-1:0] return_valid_q;
  kntb_beat_t [NUM_PORTS-1:0] return_data_q;
  logic [NUM_PORTS-1:0] return_ecc_q;
  kntb_piece_idx_t [NUM_PORTS-1:0] return_piece_q;
  kntb_cell_place_t [NUM_PORTS-1:0] return_place_q;
  kntb_beat_t [NUM_PORTS-1:0] return_rotated;
  logic [NUM_PORTS-1:0][STAGE_CELLS-1:0][CELL_DWS-1:0] return_write;
  logic [PIECE_DEPTH-1:0] piece_return;
  logic [PIECE_DEPTH-1:0] piece_return_ecc;

  logic [1:0] pack_pop;
  logic [1:0] pack_pop_sent;
  logic pack_advance;
  kntb_staged_piece_t head_hold;
  kntb_staged_piece_t head_move;
  kntb_staged_piece_t next_hold;
  kntb_staged_piece_t next_move;
  kntb_piece_idx_t piece_move_rd_ptr;
  kntb_cell_seq_t pack_free_seq;
  kntb_piece_idx_t piece_new_rd_ptr;
  kntb_staged_piece_t piece_third;
  kntb_staged_piece_t piece_fourth;
  kntb_staged_piece_t head_q;
  kntb_staged_piece_t next_q;
  kntb_staged_piece_t pack_head;
  kntb_staged_piece_t pack_next;

  // placement per cell
  function automatic kntb_cell_place_t cell_place(input logic [STAGE_W-1:0] slot,
                                                  input kntb_piece_shape_t shape);
    logic [STAGE_W-1:0] index;
    kntb_cell_place_t place;
    index = slot - shape.base;
    if ((shape.join_cells == '0) || (index < shape.join_cells)) begin
      place.rotate = shape.lead_rotate;
      place.target = slot + shape.lead_offset;
    end else begin
      place.rotate = shape.rest_rotate;
      place.target = slot + shape.rest_offset;
    end
    place.drop_first = (index == '0) && shape.drop_first;
    return place;
  endfunction

  // dw rotation toward higher positions, two levels of 4:1 selection
  function automatic kntb_beat_t rotate_dws(input kntb_beat_t data,
                                            input logic [DW_POS_W-1:0] amount);
    kntb_beat_t fine;
    kntb_beat_t coarse;
    for (int dw = 0; dw < CELL_DWS; dw++) begin
      case (amount[1:0])
        2'd0: fine[32*dw+:32] = data[32*dw+:32];
        2'd1: fine[32*dw+:32] = data[32*((dw+15)%16)+:32];
        2'd2: fine[32*dw+:32] = data[32*((dw+14)%16)+:32];
        default: fine[32*dw+:32] = data[32*((dw+13)%16)+:32];
      endcase
    end
    for (int dw = 0; dw < CELL_DWS; dw++) begin
      case (amount[3:2])
        2'd0: coarse[32*dw+:32] = fine[32*dw+:32];
        2'd1: coarse[32*dw+:32] = fine[32*((dw+12)%16)+:32];
        2'd2: coarse[32*dw+:32] = fine[32*((dw+8)%16)+:32];
        default: coarse[32*dw+:32] = fine[32*((dw+4)%16)+:32];
      endcase
    end
    return coarse;
  endfunction

  // dw positions at or above the rotation
  function automatic logic [CELL_DWS-1:0] rotate_mask(input logic [DW_POS_W-1:0] amount);
    return ~((CELL_DWS'(1) << amount) - 1'b1);
  endfunction

  // acceptance
  assign reserve_distance = alloc_seq - pack_free_seq;
  assign xmit_sched_ready = (piece_count != (PIECE_W + 1)'(PIECE_DEPTH)) &&
      (reserve_distance <= CELL_SEQ_W'(RESERVE_LIMIT - MAX_TLP_CELLS)) && !(|reader_full);
  assign piece_accept = sched_xmit_valid && xmit_sched_ready;

  // write the free entry and its mirror registers on every offer, because only the pointers
  // need to wait for the ready
  assign piece_offer = sched_xmit_valid && (piece_count != (PIECE_W + 1)'(PIECE_DEPTH));

  assign piece_internal = sched_xmit_piece.internal;
  assign piece_cells = piece_internal ? '0 : sched_xmit_piece.num_cells;
  assign piece_dws = length_dws(sched_xmit_piece.hdr.length);
  assign piece_halves_wide = (tlp_has_data(
      sched_xmit_piece.hdr.tlp_type
  ) && !piece_internal) ? (piece_dws + (LEN_W + 1)'(7)) >> 3 : (LEN_W + 1)'(1);
  assign piece_free_desc = sched_xmit_piece.last_piece && !piece_internal;

  // payload dws in the last half, zero meaning all eight
  assign piece_has_payload = tlp_has_data(sched_xmit_piece.hdr.tlp_type);
  assign piece_tail_dws = piece_dws[2:0];
  assign piece_last_keep = !piece_has_payload ? '0 :
      (piece_tail_dws == '0) ? '1 : HALF_DWS'((HALF_DWS'(1) << piece_tail_dws) - 1'b1);

  // keep the last cell when the payload ends inside it, because the next piece starts there
  assign piece_end_dw = (sched_xmit_piece.join_cells == '0) ?
      sched_xmit_piece.first_dw + piece_dws[DW_POS_W-1:0] :
      piece_dws[DW_POS_W-1:0] - sched_xmit_piece.join_dws[DW_POS_W-1:0];
  assign piece_own_cells = sched_xmit_piece.num_cells > sched_xmit_piece.join_cells;
  assign piece_keep_last = !sched_xmit_piece.last_piece && !piece_internal && piece_has_payload &&
      piece_own_cells && (piece_end_dw != '0);

  assign piece_read = !piece_internal && ((piece_cells != '0) || sched_xmit_piece.last_piece ||
      sched_xmit_piece.join_free);

  always_comb begin
    piece_entry.hdr = sched_xmit_piece.hdr;
    piece_entry.internal = piece_internal;
    piece_entry.inline_data = sched_xmit_piece.inline_data;
    piece_entry.halves = HALF_CNT_W'(piece_halves_wide);
    piece_entry.last_keep = piece_last_keep;
    piece_entry.base = alloc_seq;
    piece_entry.limit = alloc_seq + CELL_SEQ_W'(piece_cells);

    piece_shape_entry.base = alloc_seq[STAGE_W-1:0];
    piece_shape_entry.join_cells = sched_xmit_piece.join_cells;
    piece_shape_entry.drop_first = sched_xmit_piece.first_dw != '0;
    piece_shape_entry.lead_rotate = DW_POS_W'(-sched_xmit_piece.first_dw);
    piece_shape_entry.lead_offset = (sched_xmit_piece.first_dw != '0) ? '1 : '0;
    piece_shape_entry.rest_rotate = sched_xmit_piece.join_dws[DW_POS_W-1:0];
    piece_shape_entry.rest_offset = STAGE_W'(sched_xmit_piece.join_dws[DW_POS_W]) -
        STAGE_W'(sched_xmit_piece.join_cells);

    piece_job.cells = sched_xmit_piece.cells;
    piece_job.num_cells = piece_cells;
    piece_job.base = alloc_seq;
    piece_job.piece = piece_wr_ptr;
    piece_job.keep_last = piece_keep_last;
    piece_job.keep_cells = piece_internal ? '0 : sched_xmit_piece.keep_cells;
    piece_job.free_desc = piece_free_desc;
    piece_job.desc_idx = sched_xmit_piece.desc_idx;
    piece_job.join_free = sched_xmit_piece.join_free && !piece_internal;
    piece_job.join_desc_idx = sched_xmit_piece.join_desc_idx;
    piece_job.join_free_cells = sched_xmit_piece.join_free_cells;
    piece_job.lead_cells = piece_internal ? '0 : sched_xmit_piece.lead_cells;
  end

  always_ff @(posedge clk) begin
    if (piece_offer) begin
      piece_mem[piece_wr_ptr]   <= piece_entry;
      piece_shape[piece_wr_ptr] <= piece_shape_entry;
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
      assign egr_cbuf_rd_keep[source] = 1'b0;
      assign egr_cbuf_free_valid[source] = 1'b0;
      assign egr_cbuf_free_idx[source] = '0;
      assign egr_cbuf_free_answer[source] = 1'b0;
      assign egr_cbuf_free_cells[source] = 1'b0;
      assign egr_cbuf_free_lead[source] = '0;

      logic unused_own;
      assign unused_own = cbuf_egr_rd_credit[source];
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
          .egr_cbuf_rd_keep             (egr_cbuf_rd_keep[source]),
          .reader_xmit_rd_piece         (reader_piece[source]),
          .cbuf_egr_rd_credit           (cbuf_egr_rd_credit[source]),
          .egr_cbuf_free_valid          (egr_cbuf_free_valid[source]),
          .egr_cbuf_free_idx            (egr_cbuf_free_idx[source]),
          .egr_cbuf_free_answer         (egr_cbuf_free_answer[source]),
          .egr_cbuf_free_cells          (egr_cbuf_free_cells[source]),
          .egr_cbuf_free_lead           (egr_cbuf_free_lead[source])
      );
    end
  end

  // placement of granted reads
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_place
    assign read_granted[source] = egr_cbuf_rd_valid[source] && (source != PORT);
    assign read_place[source] = cell_place(
        egr_cbuf_rd_tag[source][STAGE_W-1:0], piece_shape[reader_piece[source]]
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_owner <= '0;
      stage_place <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (read_granted[source]) begin
          stage_owner[egr_cbuf_rd_tag[source][STAGE_W-1:0]] <= reader_piece[source];
          stage_place[egr_cbuf_rd_tag[source][STAGE_W-1:0]] <= read_place[source];
        end
      end
    end
  end

  // cell returns are registered with their owner and place, then rotated
  // and written in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= '0;
      return_ecc_q   <= '0;
      return_piece_q <= '0;
      return_place_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        return_valid_q[source] <= cbuf_egr_rd_valid[source] && (source != PORT);
        if (cbuf_egr_rd_valid[source]) begin
          return_ecc_q[source]   <= cbuf_egr_rd_uncorrectable[source];
          return_piece_q[source] <= stage_owner[cbuf_egr_rd_tag[source][STAGE_W-1:0]];
          return_place_q[source] <= stage_place[cbuf_egr_rd_tag[source][STAGE_W-1:0]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (cbuf_egr_rd_valid[source]) begin
        return_data_q[source] <= cbuf_egr_rd_data[source];
      end
    end
  end

  always_comb begin
    piece_return = '0;
    piece_return_ecc = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      return_rotated[source] = rotate_dws(return_data_q[source], return_place_q[source].rotate);
      for (int slot = 0; slot < STAGE_CELLS; slot++) begin
        return_write[source][slot] = '0;
        if (return_valid_q[source]) begin
          if (return_place_q[source].target == STAGE_W'(slot)) begin
            return_write[source][slot] = return_place_q[source].drop_first ? '0 :
                rotate_mask(return_place_q[source].rotate);
          end else if (return_place_q[source].target + 1'b1 == STAGE_W'(slot)) begin
            return_write[source][slot] = ~rotate_mask(return_place_q[source].rotate);
          end
        end
      end
      if (return_valid_q[source]) begin
        piece_return[return_piece_q[source]] = 1'b1;
        piece_return_ecc[return_piece_q[source]] = return_ecc_q[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int slot = 0; slot < STAGE_CELLS; slot++) begin
        for (int dw = 0; dw < CELL_DWS / 2; dw++) begin
          if (return_write[source][slot][dw]) begin
            stage_low[slot][32*dw+:32] <= return_rotated[source][32*dw+:32];
          end
          if (return_write[source][slot][CELL_DWS/2+dw]) begin
            stage_high[slot][32*dw+:32] <= return_rotated[source][HALF_W+32*dw+:32];
          end
        end
      end
    end
  end

  // piece arrival and poison
  always_comb begin
    pending_next = piece_pending;
    ecc_next = piece_ecc;
    for (int entry = 0; entry < PIECE_DEPTH; entry++) begin
      if (piece_offer && (piece_wr_ptr == PIECE_W'(entry))) begin
        pending_next[entry] = piece_cells;
        ecc_next[entry] = 1'b0;
      end else if (piece_return[entry]) begin
        pending_next[entry] = piece_pending[entry] - 1'b1;
        ecc_next[entry] = piece_ecc[entry] || piece_return_ecc[entry];
      end
      ready_next[entry] = pending_next[entry] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_pending <= '0;
      piece_ecc <= '0;
    end else begin
      piece_pending <= pending_next;
      piece_ecc <= ecc_next;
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

  // hold the oldest two pieces in registers, so the packer starts from flops
  assign pack_pop = pack_advance ? pack_pop_sent : 2'd0;
  assign piece_new_rd_ptr = piece_rd_ptr + PIECE_W'(pack_pop);
  assign piece_move_rd_ptr = piece_rd_ptr + PIECE_W'(pack_pop_sent);
  assign piece_third = piece_mem[piece_rd_ptr+PIECE_W'(2)];
  assign piece_fourth = piece_mem[piece_rd_ptr+PIECE_W'(3)];

  always_comb begin
    head_hold = (piece_offer && (piece_wr_ptr == piece_rd_ptr)) ? piece_entry : head_q;
    next_hold = (piece_offer && (piece_wr_ptr == piece_rd_ptr + 1'b1)) ? piece_entry : next_q;
    head_move = head_hold;
    next_move = next_hold;
    if (pack_pop_sent == 2'd1) begin
      head_move = next_hold;
      next_move = (piece_offer && (piece_wr_ptr == piece_move_rd_ptr + 1'b1)) ?
          piece_entry : piece_third;
    end else if (pack_pop_sent == 2'd2) begin
      head_move = (piece_offer && (piece_wr_ptr == piece_move_rd_ptr)) ? piece_entry : piece_third;
      next_move = (piece_offer && (piece_wr_ptr == piece_move_rd_ptr + 1'b1)) ?
          piece_entry : piece_fourth;
    end
  end

  always_ff @(posedge clk) begin
    head_q <= pack_advance ? head_move : head_hold;
    next_q <= pack_advance ? next_move : next_hold;
  end

  // their arrival and poison flags follow the same way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready_q <= 1'b0;
      head_ecc_q   <= 1'b0;
      next_ready_q <= 1'b0;
      next_ecc_q   <= 1'b0;
    end else begin
      head_ready_q <= ready_next[piece_new_rd_ptr];
      head_ecc_q   <= ecc_next[piece_new_rd_ptr];
      next_ready_q <= ready_next[piece_new_rd_ptr+1'b1];
      next_ecc_q   <= ecc_next[piece_new_rd_ptr+1'b1];
    end
  end

  always_comb begin
    pack_head = head_q;
    pack_head.hdr.poisoned = head_q.hdr.poisoned || head_ecc_q;
    pack_next = next_q;
    pack_next.hdr.poisoned = next_q.hdr.poisoned || next_ecc_q;
  end

  kntb_txpack u_txpack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .xmit_pack_head_valid(piece_count != '0),
      .xmit_pack_head_ready(head_ready_q),
      .xmit_pack_head_ecc  (head_ecc_q),
      .xmit_pack_head      (pack_head),
      .xmit_pack_next_valid(piece_count > (PIECE_W + 1)'(1)),
      .xmit_pack_next_ready(next_ready_q),
      .xmit_pack_next_ecc  (next_ecc_q),
      .xmit_pack_next      (pack_next),
      .pack_xmit_pop       (pack_pop_sent),
      .pack_xmit_advance   (pack_advance),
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

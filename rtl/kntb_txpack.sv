module kntb_txpack
  import kntb_pkg::*;
  import kntb_egress_xmit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // oldest two pieces of the queue
    input logic xmit_pack_head_valid,
    input logic xmit_pack_head_ready,
    input logic xmit_pack_head_ecc,
    input kntb_staged_piece_t xmit_pack_head,
    input logic xmit_pack_next_valid,
    input logic xmit_pack_next_ready,
    input logic xmit_pack_next_ecc,
    input kntb_staged_piece_t xmit_pack_next,
    output logic [1:0] pack_xmit_pop,
    output logic pack_xmit_advance,
    output kntb_cell_seq_t pack_xmit_free_seq,

    // staging buffer, lower and upper halves of every cell
    input logic [STAGE_CELLS-1:0][HALF_W-1:0] xmit_pack_stage_low,
    input logic [STAGE_CELLS-1:0][HALF_W-1:0] xmit_pack_stage_high,

    output logic ntb_ctl_tx_valid,
    output kntb_beat_t ntb_ctl_tx_data,
    output logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
    output kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
    input logic ctl_ntb_tx_ready,

    output kntb_err_event_t pack_regs_err
);

  logic [HALF_CNT_W-1:0] head_half_sent;
  logic [HALF_CNT_W-1:0] head_half_plus_one;
  logic [HALF_CNT_W-1:0] head_half_plus_two;
  logic error_valid;
  kntb_tlp_hdr_t error_hdr;

  logic beat_advance;
  logic head_start;
  logic head_go;
  logic head_end_low;
  logic head_end_high;
  logic next_go;
  logic next_end_high;
  logic head_error;
  logic next_error;
  logic [HALF_W-1:0] slot_low_data;
  logic [HALF_W-1:0] slot_high_data;
  logic [HALF_DWS-1:0] slot_low_keep;
  logic [HALF_DWS-1:0] slot_high_keep;
  logic [HALF_CNT_W-1:0] head_half_next;
  kntb_cell_seq_t free_seq_next;
  kntb_cell_seq_t head_cell_done;

  // one payload half of a staged piece
  function automatic logic [HALF_W-1:0] piece_half(
      input logic internal, input logic [63:0] inline_data, input logic [STAGE_W-1:0] base,
      input logic [HALF_CNT_W-1:0] half, input logic [STAGE_CELLS-1:0][HALF_W-1:0] stage_low,
      input logic [STAGE_CELLS-1:0][HALF_W-1:0] stage_high);
    logic [STAGE_W-1:0] slot;
    slot = base + half[HALF_CNT_W-1:1];
    if (internal) begin
      return HALF_W'(inline_data);
    end
    return half[0] ? stage_high[slot] : stage_low[slot];
  endfunction

  function automatic logic [HALF_W-1:0] keep_dws(input logic [HALF_W-1:0] data,
                                                 input logic [HALF_DWS-1:0] keep);
    logic [HALF_W-1:0] kept;
    for (int dw = 0; dw < HALF_DWS; dw++) begin
      kept[32*dw+:32] = keep[dw] ? data[32*dw+:32] : '0;
    end
    return kept;
  endfunction

  // slot decisions
  assign beat_advance = !ntb_ctl_tx_valid || ctl_ntb_tx_ready;
  assign head_start = head_half_sent == '0;
  assign head_go = xmit_pack_head_valid && (!head_start || xmit_pack_head_ready);
  // the half count is compared with registered sums, so no subtract sits
  // in front of the half selection
  assign head_end_low = xmit_pack_head.halves == head_half_plus_one;
  assign head_end_high = xmit_pack_head.halves == head_half_plus_two;
  assign head_error = head_start && xmit_pack_head_ecc;
  assign next_error = xmit_pack_next_ecc;

  // two poisoned starts in one beat would need two error events, so the
  // second one waits for the next beat
  assign next_go = head_end_low && xmit_pack_next_valid && xmit_pack_next_ready &&
      !(head_error && next_error);
  assign next_end_high = xmit_pack_next.halves == HALF_CNT_W'(1);

  // pieces that leave if the beat advances, so the transmit ready enters only at the last select
  assign pack_xmit_advance = beat_advance;

  always_comb begin
    pack_xmit_pop  = 2'd0;
    head_half_next = head_half_sent;
    head_cell_done = xmit_pack_head.base + CELL_SEQ_W'(head_half_sent[HALF_CNT_W-1:1]) + 1'b1;
    free_seq_next  = pack_xmit_free_seq;
    if (head_go) begin
      if (head_end_low && next_go && next_end_high) begin
        pack_xmit_pop  = 2'd2;
        head_half_next = '0;
        free_seq_next  = xmit_pack_next.limit;
      end else if (head_end_low) begin
        pack_xmit_pop  = 2'd1;
        head_half_next = next_go ? HALF_CNT_W'(1) : '0;
        free_seq_next  = xmit_pack_head.limit;
      end else if (head_end_high) begin
        pack_xmit_pop  = 2'd1;
        head_half_next = '0;
        free_seq_next  = xmit_pack_head.limit;
      end else begin
        head_half_next = head_half_sent + HALF_CNT_W'(2);
        free_seq_next  = head_cell_done;
      end
    end
  end

  // beat assembly
  assign slot_low_data = piece_half(
      xmit_pack_head.internal,
      xmit_pack_head.inline_data,
      xmit_pack_head.base[STAGE_W-1:0],
      head_half_sent,
      xmit_pack_stage_low,
      xmit_pack_stage_high
  );
  assign slot_high_data = head_end_low ? piece_half(
      xmit_pack_next.internal,
      xmit_pack_next.inline_data,
      xmit_pack_next.base[STAGE_W-1:0],
      '0,
      xmit_pack_stage_low,
      xmit_pack_stage_high
  ) : piece_half(
      xmit_pack_head.internal,
      xmit_pack_head.inline_data,
      xmit_pack_head.base[STAGE_W-1:0],
      head_half_sent + 1'b1,
      xmit_pack_stage_low,
      xmit_pack_stage_high
  );

  // bytes outside every payload go out as zero, so no stale data of another tlp leaks
  always_comb begin
    slot_low_keep = head_end_low ? xmit_pack_head.last_keep : '1;
    if (head_end_low) begin
      slot_high_keep = !next_go ? '0 : next_end_high ? xmit_pack_next.last_keep : '1;
    end else if (head_end_high) begin
      slot_high_keep = xmit_pack_head.last_keep;
    end else begin
      slot_high_keep = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_half_sent <= '0;
      head_half_plus_one <= HALF_CNT_W'(1);
      head_half_plus_two <= HALF_CNT_W'(2);
      pack_xmit_free_seq <= '0;
      ntb_ctl_tx_valid <= 1'b0;
      error_valid <= 1'b0;
    end else begin
      if (beat_advance) begin
        head_half_sent <= head_half_next;
        head_half_plus_one <= head_half_next + HALF_CNT_W'(1);
        head_half_plus_two <= head_half_next + HALF_CNT_W'(2);
        pack_xmit_free_seq <= free_seq_next;
        ntb_ctl_tx_valid <= head_go;
      end
      error_valid <= beat_advance && head_go && (head_error || (next_go && next_error));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ntb_ctl_tx_sop <= '0;
    end else if (beat_advance && head_go) begin
      ntb_ctl_tx_sop <= {next_go, head_start};
    end
  end

  always_ff @(posedge clk) begin
    if (beat_advance && head_go) begin
      ntb_ctl_tx_data <= {
        keep_dws(slot_high_data, slot_high_keep), keep_dws(slot_low_data, slot_low_keep)
      };
      ntb_ctl_tx_hdr[0] <= head_start ? xmit_pack_head.hdr : '0;
      ntb_ctl_tx_hdr[1] <= next_go ? xmit_pack_next.hdr : '0;
      error_hdr <= head_error ? xmit_pack_head.hdr : xmit_pack_next.hdr;
    end
  end

  assign pack_regs_err.valid = error_valid;
  assign pack_regs_err.code  = ERR_ECC_UNCORR;
  assign pack_regs_err.hdr   = error_hdr;

endmodule

module kntb_sched_stall
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [STALL_WEIGHT_W-1:0] regs_stall_weight,
  input logic [STALL_SCORE_W-1:0] regs_stall_threshold,

  // heads of each class held by the destination's credits alone
  input logic [NUM_CLASSES-1:0] sched_stall_held,

  // own port unavailable, scores held at zero
  input logic ctn_stall_clear,

  // transmit beats
  input logic ntb_ctl_tx_valid,
  input logic ctl_ntb_tx_ready,
  input logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  input kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,

  output logic egr_ctn_stall
);

  typedef logic signed [STALL_SCORE_W+1:0] score_diff_t;

  logic [NUM_CLASSES-1:0] held_q;
  logic beat_q;
  logic [NUM_SLOTS-1:0] sop_q;
  kntb_class_e [NUM_SLOTS-1:0] sop_class_q;
  kntb_class_e open_class_q;
  logic [NUM_CLASSES-1:0] beat_class;
  logic [NUM_CLASSES-1:0][STALL_SCORE_W-1:0] score_q;
  logic stall_q;
  logic clear_q;

  // inputs registered, scores follow one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      clear_q <= 1'b0;
      beat_q <= 1'b0;
      sop_q <= '0;
      sop_class_q <= {NUM_SLOTS{CLS_P}};
    end else begin
      held_q <= sched_stall_held;
      clear_q <= ctn_stall_clear;
      beat_q <= ntb_ctl_tx_valid && ctl_ntb_tx_ready;
      sop_q <= ntb_ctl_tx_sop;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        sop_class_q[slot] <= tlp_class(ntb_ctl_tx_hdr[slot].tlp_type);
      end
    end
  end

  // classes carried by a beat
  // a beat with an idle lower half still counts for the open class, which only lowers its score
  // early
  always_comb begin
    beat_class = '0;
    if (beat_q) begin
      if (!sop_q[0]) begin
        beat_class[open_class_q] = 1'b1;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (sop_q[slot]) begin
          beat_class[sop_class_q[slot]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_class_q <= CLS_P;
    end else if (beat_q) begin
      if (sop_q[1]) begin
        open_class_q <= sop_class_q[1];
      end else if (sop_q[0]) begin
        open_class_q <= sop_class_q[0];
      end
    end
  end

  // score per class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_q <= '0;
      stall_q <= 1'b0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        score_diff_t lowered;
        lowered = score_diff_t'({1'b0, score_q[cls]}) + score_diff_t'(held_q[cls]) -
            score_diff_t'({1'b0, regs_stall_weight});
        if (clear_q) begin
          score_q[cls] <= '0;
        end else if (beat_class[cls]) begin
          score_q[cls] <= lowered[STALL_SCORE_W+1] ? '0 : STALL_SCORE_W'(lowered);
        end else if (held_q[cls] && (score_q[cls] != '1)) begin
          score_q[cls] <= score_q[cls] + STALL_SCORE_W'(1);
        end
      end
      stall_q <= (score_q[0] > regs_stall_threshold) || (score_q[1] > regs_stall_threshold) ||
          (score_q[2] > regs_stall_threshold);
    end
  end

  assign egr_ctn_stall = stall_q;

  logic unused_hdr;
  assign unused_hdr = ^ntb_ctl_tx_hdr;

endmodule

// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_sched_stall_checker
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [STALL_WEIGHT_W-1:0] regs_stall_weight,
  input logic [STALL_SCORE_W-1:0] regs_stall_threshold,
  input logic [NUM_CLASSES-1:0] held_q,
  input logic clear_q,
  input logic [NUM_CLASSES-1:0] beat_class,
  input logic [NUM_CLASSES-1:0][STALL_SCORE_W-1:0] score_q,
  input logic egr_ctn_stall
);

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    // a score rises by at most one, and only on a held cycle without a beat
    a_score_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        score_q[cls] != '1 |=>
        (score_q[cls] <= $past(score_q[cls]) + STALL_SCORE_W'($past(held_q[cls]))));

    // a beat of the class never lets it rise while the weight is set
    a_score_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_class[cls] && (regs_stall_weight != '0) |=> score_q[cls] <= $past(score_q[cls]));

    a_score_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !held_q[cls] && !beat_class[cls] && !clear_q |=> $stable(score_q[cls]));

    a_score_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_q |=> score_q[cls] == '0);
  end

  // the flag follows the scores one cycle later
  a_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> egr_ctn_stall == $past((score_q[0] > regs_stall_threshold) ||
                                 (score_q[1] > regs_stall_threshold) ||
                                 (score_q[2] > regs_stall_threshold)));

endmodule

bind kntb_sched_stall kntb_sched_stall_checker u_stall_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .regs_stall_weight   (regs_stall_weight),
  .regs_stall_threshold(regs_stall_threshold),
  .held_q              (held_q),
  .clear_q             (clear_q),
  .beat_class          (beat_class),
  .score_q             (score_q),
  .egr_ctn_stall       (egr_ctn_stall)
);

// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_egress_mark_checker
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input logic [NUM_PORTS-1:0][1:0] mark_armed_q,
  input logic [NUM_PORTS-1:0] head_armed,
  input logic [NUM_PORTS-1:0] head_mark_valid,
  input logic [NUM_PORTS-1:0] late,
  input kntb_desc_t [NUM_PORTS-1:0] head_mark_desc,
  input logic [NUM_PORTS-1:0] mark_convert,
  input logic [NUM_PORTS-1:0] mark_drop,
  input logic [NUM_PORTS-1:0] mark_reseg_marked,
  input logic [NUM_PORTS-1:0] mark_reseg_drop,
  input logic [NUM_PORTS-1:0] remember,
  input logic [NUM_PORTS-1:0] forget,
  input logic [NUM_PORTS-1:0] sched_mark_grant,
  input logic [NUM_PORTS-1:0] mark_sent_q,
  input logic [NUM_PORTS-1:0] purge_mark_pulse,
  input logic [NUM_PORTS-1:0] purge_mark_fence,
  input logic [NUM_PORTS-1:0] ing_egr_contain_epoch,
  input logic [NUM_PORTS-1:0] mark_answered_q
);

  // answered record written in the cycle of its remember or forget
  logic [NUM_PORTS-1:0][1:0][TRK_ENTRIES-1:0] shadow_answered_q;
  logic [NUM_PORTS-1:0] shadow_head_answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_answered_q <= '0;
      shadow_head_answered_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        shadow_head_answered_q[port] <=
            shadow_answered_q[port][head_mark_desc[port].contain_epoch][head_mark_desc[port].trk_first];
        for (int epoch = 0; epoch < 2; epoch++) begin
          if (purge_mark_pulse[port] && purge_mark_fence[port] &&
              (ing_egr_contain_epoch[port] == 1'(epoch))) begin
            shadow_answered_q[port][epoch] <= '0;
          end else if (head_mark_desc[port].contain_epoch == 1'(epoch)) begin
            if (remember[port]) begin
              shadow_answered_q[port][epoch][head_mark_desc[port].trk_first] <= 1'b1;
            end else if (forget[port]) begin
              shadow_answered_q[port][epoch][head_mark_desc[port].trk_first] <= 1'b0;
            end
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // aborts only while armed by a fence purge of that peer
    a_mark_armed :
    assert property (@(posedge clk) disable iff (!rst_n)
        mark_convert[port] |-> head_armed[port] && (port != PORT));

    // a completion behind a write that the fence dropped never leaves as a success
    a_mark_fence_drop_converted :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_mark_grant[port] && head_mark_valid[port] && head_mark_desc[port].behind_fence_drop
        |-> head_armed[port] && (mark_convert[port] || head_mark_desc[port].cpl_status != CPL_SC));

    c_mark_fence_drop :
    cover property (@(posedge clk) disable iff (!rst_n)
        sched_mark_grant[port] && mark_convert[port] && head_mark_desc[port].behind_fence_drop);

    a_mark_drop_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n) mark_drop[port] |-> !sched_mark_grant[port]);

    a_mark_one_kind :
    assert property (@(posedge clk) disable iff (!rst_n) !(mark_convert[port] && mark_drop[port]));

    // an abort or a drop only for a head the piece register was told is marked
    a_mark_reseg_marked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mark_convert[port] || (mark_drop[port] && !mark_sent_q[port])) |-> mark_reseg_marked[port]);

    a_mark_reseg_drop :
    assert property (@(posedge clk) disable iff (!rst_n) mark_reseg_drop[port] |-> mark_drop[port]);

    c_mark_convert :
    cover property (@(posedge clk) disable iff (!rst_n) sched_mark_grant[port] && mark_convert[port]);

    c_mark_dropped :
    cover property (@(posedge clk) disable iff (!rst_n) mark_reseg_drop[port]);

    a_mark_remember_forget :
    assert property (@(posedge clk) disable iff (!rst_n) !(remember[port] && forget[port]));

    // a completion queued after the release meets the marks still kept
    c_mark_new_epoch :
    cover property (@(posedge clk) disable iff (!rst_n)
        mark_armed_q[port][!head_mark_desc[port].contain_epoch] && head_mark_valid[port]);

    // a second fence while completions of the first are still queued
    c_mark_both_epochs :
    cover property (@(posedge clk) disable iff (!rst_n) &mark_armed_q[port]);

    // a set stays armed while a head of its epoch that is not checked as late waits at the marks
    for (genvar epoch = 0; epoch < 2; epoch++) begin : g_epoch
      a_mark_kept_under_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          mark_armed_q[port][epoch] && head_mark_valid[port] && !late[port] &&
          (head_mark_desc[port].contain_epoch == 1'(epoch))
          |=> mark_armed_q[port][epoch]);
    end

    c_mark_forget :
    cover property (@(posedge clk) disable iff (!rst_n) forget[port]);

    // the registered write of the record is never seen late by a head
    a_mark_answered_at_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        mark_answered_q[port] == shadow_head_answered_q[port]);
  end

endmodule

bind kntb_egress_mark kntb_egress_mark_checker #(
    .PORT(PORT)
) u_mark_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .mark_armed_q    (mark_armed_q),
  .head_armed      (head_armed),
  .head_mark_valid (head_mark_valid),
  .late            (late),
  .head_mark_desc  (head_mark_desc),
  .mark_convert    (mark_convert),
  .mark_drop       (mark_drop),
  .mark_reseg_marked(mark_reseg_marked),
  .mark_reseg_drop (mark_reseg_drop),
  .remember        (remember),
  .forget          (forget),
  .sched_mark_grant(sched_mark_grant),
  .mark_sent_q     (mark_sent_q),
  .purge_mark_pulse(purge_mark_pulse),
  .purge_mark_fence(purge_mark_fence),
  .ing_egr_contain_epoch(ing_egr_contain_epoch),
  .mark_answered_q (mark_answered_q)
);

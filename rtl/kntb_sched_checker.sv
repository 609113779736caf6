// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_sched_checker
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
#(
  parameter int unsigned SERVICE_BOUND = 32768
) (
  input logic clk,
  input logic rst_n,
  input logic sched_grant_valid,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_grant,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] eligible,
  input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] credit_hdr_q,
  input logic [NUM_CLASSES-1:0][CREDIT_W-1:0] credit_data_q,
  input logic [NUM_PORTS-1:0][DEFICIT_W-1:0] deficit_q,
  input kntb_sched_cand_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_sched_cand,
  input kntb_credit_infinite_t [NUM_CLASSES-1:0] ctl_sched_credit_infinite,
  input logic [CELL_CNT_W-1:0] cbuf_sched_split_room,
  input logic [NUM_PORTS-1:0] trk_sched_head_next,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_credit_stall
);

  localparam int unsigned WAIT_W = $clog2(SERVICE_BOUND + 1);
  localparam int unsigned DEFICIT_LIMIT = 16 * QUANTUM_BYTES + (1 << COST_W);

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][WAIT_W-1:0] wait_q;

  // cycles each head has been eligible without a grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (!eligible[source][cls] || sched_grant[source][cls]) begin
            wait_q[source][cls] <= '0;
          end else if (wait_q[source][cls] != WAIT_W'(SERVICE_BOUND)) begin
            wait_q[source][cls] <= wait_q[source][cls] + WAIT_W'(1);
          end
        end
      end
    end
  end

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
      a_grant_eligible :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_grant[source][cls] |-> eligible[source][cls]);

      a_bounded_service :
      assert property (@(posedge clk) disable iff (!rst_n)
          wait_q[source][cls] < WAIT_W'(SERVICE_BOUND));

      // holds while the buffer's room reflects a take from the next cycle
      a_split_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_grant[source][cls] && !trk_sched_head_next[source] |->
          head_sched_cand[source][cls].reserve_cells <= cbuf_sched_split_room);

      a_stall_not_eligible :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_credit_stall[source][cls] |-> !eligible[source][cls]);

      a_data_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_grant[source][cls] && !ctl_sched_credit_infinite[cls].data |->
          (CREDIT_W + 1)'(credit_data_q[cls]) >=
          (CREDIT_W + 1)'(head_sched_cand[source][cls].data_need));
    end

    a_deficit_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(deficit_q[source]) < DEFICIT_LIMIT);
  end

  logic [NUM_CLASSES-1:0] class_granted;

  always_comb begin
    class_granted = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      class_granted = class_granted | sched_grant[source];
    end
  end

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_credit
    a_hdr_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        class_granted[cls] &&
        !ctl_sched_credit_infinite[cls].hdr |->
        credit_hdr_q[cls] != '0);
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sched_grant
  ) && (sched_grant_valid == (|sched_grant)));

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (|eligible) |-> sched_grant_valid);

endmodule

bind kntb_sched kntb_sched_checker u_sched_checker (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .sched_grant_valid        (sched_grant_valid),
  .sched_grant              (sched_grant),
  .eligible                 (eligible),
  .credit_hdr_q             (credit_hdr_q),
  .credit_data_q            (credit_data_q),
  .deficit_q                (deficit_q),
  .head_sched_cand          (head_sched_cand),
  .ctl_sched_credit_infinite(ctl_sched_credit_infinite),
  .cbuf_sched_split_room    (cbuf_sched_split_room),
  .trk_sched_head_next      (trk_sched_head_next),
  .sched_credit_stall       (sched_credit_stall)
);

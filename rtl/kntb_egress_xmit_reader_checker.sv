// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_egress_xmit_reader_checker
  import kntb_pkg::*;
  import kntb_egress_xmit_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic xmit_reader_push_valid,
  input kntb_read_job_t xmit_reader_push_job,
  input logic reader_xmit_full,
  input logic issue,
  input logic credit_q,
  input logic [$clog2(CBUF_RD_SLOTS+1)-1:0] slots_q,
  input logic [5:0] issued_q,
  input logic [5:0] taken_q,
  input logic [3:0] free_count,
  input logic free_release,
  input logic [5:0] free_lag,
  input logic egr_cbuf_rd_valid,
  input kntb_cell_ptr_t egr_cbuf_rd_ptr,
  input logic egr_cbuf_rd_keep,
  input logic egr_cbuf_free_valid,
  input logic [1:0] free_push,
  input logic job_full
);

  logic [5:0] outstanding;
  logic [NUM_CELLS-1:0] cell_freed;

  assign outstanding = issued_q - taken_q;

  // read slots at the buffer
  a_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(slots_q) <= CBUF_RD_SLOTS);

  a_slots_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_q |-> int'(slots_q) < CBUF_RD_SLOTS);

  a_issue_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> slots_q != '0 || credit_q);

  a_slots_match_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(outstanding) + int'(slots_q) == CBUF_RD_SLOTS);

  a_read_registered :
  assert property (@(posedge clk) disable iff (!rst_n) issue |=> egr_cbuf_rd_valid);

  // job and free queues
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) xmit_reader_push_valid |-> !reader_xmit_full);

  a_free_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) <= 8);

  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) free_push[1] |-> free_push[0]);

  // a free leaves only once the buffer has taken every read before it
  a_free_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_release |-> free_lag == '0 || free_lag[5]);

  a_free_registered :
  assert property (@(posedge clk) disable iff (!rst_n) free_release |=> egr_cbuf_free_valid);

  // frees owed to the buffer: a job brings its own or partial free and the tail it joins
  int unsigned owed_frees;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_frees <= 0;
    end else begin
      owed_frees <= owed_frees
          + (xmit_reader_push_valid ? int'(xmit_reader_push_job.free_desc
              || xmit_reader_push_job.lead_cells != '0) + int'(xmit_reader_push_job.join_free) : 0)
          - int'(free_release);
    end
  end

  // the reader refuses a job only when its job queue is full or it owes more than
  // PIECE_DEPTH - 2 frees
  a_full_only_at_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_xmit_full == (job_full || owed_frees > PIECE_DEPTH - 2));

  // a read without keep frees its cell, which only a later job can read again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_freed <= '0;
    end else begin
      if (xmit_reader_push_valid) begin
        for (int index = 0; index < MAX_TLP_CELLS; index++) begin
          if (index < int'(xmit_reader_push_job.num_cells)) begin
            cell_freed[xmit_reader_push_job.cells[index]] <= 1'b0;
          end
        end
      end
      if (egr_cbuf_rd_valid && !egr_cbuf_rd_keep) begin
        cell_freed[egr_cbuf_rd_ptr] <= 1'b1;
      end
    end
  end

  a_no_read_after_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_cbuf_rd_valid |-> !cell_freed[egr_cbuf_rd_ptr]);

endmodule

bind kntb_egress_xmit_reader kntb_egress_xmit_reader_checker u_reader_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .xmit_reader_push_valid(xmit_reader_push_valid),
  .xmit_reader_push_job  (xmit_reader_push_job),
  .reader_xmit_full      (reader_xmit_full),
  .issue                 (issue),
  .credit_q              (credit_q),
  .slots_q               (slots_q),
  .issued_q              (issued_q),
  .taken_q               (taken_q),
  .free_count            (free_count),
  .free_release          (free_release),
  .free_lag              (free_lag),
  .egr_cbuf_rd_valid     (egr_cbuf_rd_valid),
  .egr_cbuf_rd_ptr       (egr_cbuf_rd_ptr),
  .egr_cbuf_rd_keep      (egr_cbuf_rd_keep),
  .egr_cbuf_free_valid   (egr_cbuf_free_valid),
  .free_push             (free_push),
  .job_full              (job_count == (JOB_W + 1)'(JOB_DEPTH))
);

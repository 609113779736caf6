// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_egress_checker
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input logic [NUM_PORTS-1:0] ctn_egr_purge,
  input logic [NUM_PORTS-1:0] egr_ctn_purge_done,
  input logic [NUM_PORTS-1:0] unavail_q,
  input logic [NUM_PORTS-1:0] purge_q,
  input logic [NUM_PORTS-1:0] purge_busy_q,
  input logic [NUM_PORTS-1:0] purge_fence_held_q,
  input logic [NUM_PORTS-1:0] purge_finish,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] grant,
  input logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
  input logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
  input logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
  input logic discard_valid_q,
  input logic issue_purge_ready
);

  localparam int unsigned PURGE_LIMIT = 2048;

  logic [NUM_PORTS-1:0][1:0] owed_q;
  logic [NUM_PORTS-1:0] closed_q;
  logic own_closed_q;
  logic [NUM_PORTS-1:0][$clog2(PURGE_LIMIT+1)-1:0] age_q;

  // purges not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        owed_q[port] <= owed_q[port] + 2'(ctn_egr_purge[port]) - 2'(egr_ctn_purge_done[port]);
      end
    end
  end

  // sources closed by a finished purge until the port is available again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= '0;
      own_closed_q <= 1'b0;
      age_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (purge_finish[port] && purge_fence_held_q[port] && (port != PORT)) begin
          closed_q[port] <= 1'b1;
        end else if (!unavail_q[port]) begin
          closed_q[port] <= 1'b0;
        end
        age_q[port] <= purge_busy_q[port] ? age_q[port] + 1'b1 : '0;
      end
      if (purge_finish[PORT]) begin
        own_closed_q <= 1'b1;
      end else if (!unavail_q[PORT]) begin
        own_closed_q <= 1'b0;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // one done per purge, and at most the fence that follows a block before its done
    a_done_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
      egr_ctn_purge_done[port] |-> owed_q[port] != '0);

    a_purge_not_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctn_egr_purge[port] |-> owed_q[port] <= 2'd1);

    a_purge_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) age_q[port] < PURGE_LIMIT);

    // nothing but completions of a fenced source after its purge is done
    a_fenced_source_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        closed_q[port] |-> !grant[port][CLS_P] && !grant[port][CLS_NP]);

    // no read of an unavailable peer is granted
    a_unavailable_source_no_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        (port != PORT) && unavail_q[port] |-> !grant[port][CLS_NP]);

    // a free with cells is a plain free
    a_free_cells_plain :
    assert property (@(posedge clk) disable iff (!rst_n)
        egr_cbuf_free_cells[port] |-> egr_cbuf_free_valid[port] && !egr_cbuf_free_answer[port]);
  end

  a_own_port_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) own_closed_q |-> grant == '0);

  // the rest of a purged head never waits on a grant
  a_discard_alone :
  assert property (@(posedge clk) disable iff (!rst_n) discard_valid_q |-> grant == '0);

  a_discard_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_valid_q && !issue_purge_ready |=> discard_valid_q);

  c_peer_purge :
  cover property (@(posedge clk) disable iff (!rst_n) |(purge_finish & ~(NUM_PORTS'(1) << PORT)));

  c_own_purge :
  cover property (@(posedge clk) disable iff (!rst_n) purge_finish[PORT]);

  c_concurrent_purge :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(purge_busy_q) > 1);

  c_purge_joins_open :
  cover property (@(posedge clk) disable iff (!rst_n) (purge_q & purge_busy_q) != '0);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) discard_valid_q);

endmodule

bind kntb_egress_purge kntb_egress_checker #(
    .PORT(PORT)
) u_egress_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .ctn_egr_purge       (ctn_egr_purge),
  .egr_ctn_purge_done  (egr_ctn_purge_done),
  .unavail_q           (unavail_q),
  .purge_q             (purge_q),
  .purge_busy_q        (purge_busy_q),
  .purge_fence_held_q  (purge_fence_held_q),
  .purge_finish        (purge_finish),
  .grant               (sched_purge_grant),
  .egr_cbuf_free_valid (egr_cbuf_free_valid),
  .egr_cbuf_free_answer(egr_cbuf_free_answer),
  .egr_cbuf_free_cells (egr_cbuf_free_cells),
  .discard_valid_q     (discard_valid_q),
  .issue_purge_ready   (issue_purge_ready)
);

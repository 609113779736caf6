// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_stats_checker
  import kntb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] egr_stats_valid,
    input logic [NUM_PORTS-1:0][STATS_BYTES_W-1:0] egr_stats_bytes,

    input logic regs_stats_rd_valid,
    input kntb_stats_rd_req_t regs_stats_rd_req,
    input logic stats_regs_rd_valid
);

  // answers in flight, one bit per cycle of latency
  logic [STATS_RD_LATENCY-1:0] read_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[STATS_RD_LATENCY-2:0], regs_stats_rd_valid};
    end
  end

  a_answer_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats_regs_rd_valid == read_pipe[STATS_RD_LATENCY-1]);

  a_reader_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_stats_rd_valid |-> regs_stats_rd_req.reader < STATS_READER_W'(STATS_READERS));

  a_counter_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_stats_rd_valid |-> regs_stats_rd_req.counter inside {STATS_BYTES, STATS_TLPS, STATS_STALLS});

  for (genvar dest = 0; dest < NUM_PORTS; dest++) begin : g_dest
    a_bytes_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      egr_stats_valid[dest] |-> egr_stats_bytes[dest] <= STATS_BYTES_W'(MAX_PAYLOAD_BYTES));
  end

endmodule

bind kntb_stats kntb_stats_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .egr_stats_valid    (egr_stats_valid),
    .egr_stats_bytes    (egr_stats_bytes),
    .regs_stats_rd_valid(regs_stats_rd_valid),
    .regs_stats_rd_req  (regs_stats_rd_req),
    .stats_regs_rd_valid(stats_regs_rd_valid)
);

// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_local_fifo_checker #(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic pop,
    input logic [COUNT_W-1:0] count_q
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !pop |-> int'(count_q) < int'(DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);

endmodule

bind kntb_local_fifo kntb_local_fifo_checker #(
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .pop       (pop),
    .count_q   (count_q)
);

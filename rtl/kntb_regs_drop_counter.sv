module kntb_regs_drop_counter
  import kntb_regs_pkg::*;
#(
    parameter int unsigned STEP_W = 1
) (
  input logic clk,
  input logic rst_n,
  input logic clear_write,
  input logic [STEP_W-1:0] step,
  output logic [DROP_COUNT_W-1:0] count
);

  localparam logic [DROP_COUNT_W-1:0] COUNT_MAX = '1;

  logic clear_q;
  logic [DROP_COUNT_W-1:0] count_q;
  logic [DROP_COUNT_W:0] sum;

  // the clear is registered after the decode, so it stays out of the adder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_write;
    end
  end

  // drops of the clearing cycle are kept
  assign sum = {1'b0, clear_q ? '0 : count_q} + (DROP_COUNT_W + 1)'(step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= sum[DROP_COUNT_W] ? COUNT_MAX : sum[DROP_COUNT_W-1:0];
    end
  end

  assign count = count_q;

endmodule

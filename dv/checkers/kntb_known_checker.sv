// every control output must be known on each clock edge after reset ends
module kntb_known_checker #(
  parameter int unsigned WIDTH = 1
) (
  input logic clk,
  input logic rst_n,
  input logic [WIDTH-1:0] value
);

  int unsigned checked_cycles = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      checked_cycles++;
    end
  end

  a_known_after_reset: assert property (@(posedge clk) rst_n === 1'b1 |-> !$isunknown(value))
  else $error("control output unknown after reset: %b", value);

  // a run that never leaves reset has checked nothing
  final begin
    if (checked_cycles == 0) begin
      $error("no cycle after reset was checked");
    end else begin
      $display("known outputs checked on %0d cycles after reset", checked_cycles);
    end
  end

endmodule

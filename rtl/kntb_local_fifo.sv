module kntb_local_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic pop,
    output logic head_valid,
    output logic [WIDTH-1:0] head_data
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  if (DEPTH != (1 << INDEX_W)) begin : g_depth_check
    $error("kntb_local_fifo: DEPTH %0d must be a power of two", DEPTH);
  end

  logic [WIDTH-1:0] slot_q[DEPTH];
  logic [INDEX_W-1:0] rd_ptr_q;
  logic [INDEX_W-1:0] wr_ptr_q;
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push_valid && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push_valid) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      slot_q[wr_ptr_q] <= push_data;
    end
  end

  assign head_valid = count_q != '0;
  assign head_data  = slot_q[rd_ptr_q];

endmodule

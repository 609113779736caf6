module kntb_reset_sync (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  logic release_meta_q;

  // asynchronous assert, release after two edges
  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      release_meta_q <= 1'b0;
      rst_sync_n <= 1'b0;
    end else begin
      release_meta_q <= 1'b1;
      rst_sync_n <= release_meta_q;
    end
  end

endmodule

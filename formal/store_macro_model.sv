module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // the first four words, which hold every index that the ownership proof reaches
  logic [63:0] memory[4];

  always_ff @(posedge wclk) begin
    if (wen_in && waddr_in < 7'd4) begin
      memory[waddr_in[1:0]] <= (wdata_in & wmask_in) | (memory[waddr_in[1:0]] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && raddr_in == waddr_in)) begin
      rdata_out <= memory[raddr_in[1:0]];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

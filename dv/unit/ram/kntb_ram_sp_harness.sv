module kntb_ram_sp_harness #(
    parameter int DEPTH  = 128,
    parameter int WIDTH  = 64,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   error_count
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int HOT_COUNT = 4;
  localparam int MIN_CHECKS = CYCLES / 8;

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  // reference model
  logic [     WIDTH-1:0] expected    [    DEPTH];
  bit                    written     [    DEPTH];
  int                    hot_address [HOT_COUNT];
  int                    check_count;

  kntb_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic int random_address();
    if ($urandom_range(1) == 0) begin
      return hot_address[$urandom_range(HOT_COUNT-1)];
    end
    return int'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    int operation;
    int address;
    int read_address;
    bit read_pending;

    done = 1'b0;
    error_count = 0;
    check_count = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    read_pending = 1'b0;
    read_address = 0;
    for (int index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end
    for (int index = 0; index < HOT_COUNT; index++) begin
      hot_address[index] = int'($urandom_range(DEPTH - 1));
    end
    hot_address[HOT_COUNT-1] = DEPTH - 1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // check the read issued on the last edge
      if (read_pending && written[read_address]) begin
        check_count++;
        if (rdata !== expected[read_address]) begin
          error_count++;
          if (error_count <= 10) begin
            $error("kntb_ram_sp %0dx%0d: address %0d read %h, expected %h", DEPTH, WIDTH,
                   read_address, rdata, expected[read_address]);
          end
        end
      end

      // next operation
      operation = int'($urandom_range(9));
      address = random_address();
      read_pending = 1'b0;
      en = operation >= 2;
      we = operation >= 6;
      addr = ADDR_WIDTH'(address);
      wdata = random_word();
      if (en && we) begin
        expected[address] = wdata;
        written[address]  = 1'b1;
      end else if (en) begin
        read_pending = 1'b1;
        read_address = address;
      end
    end

    @(negedge clk);
    en = 1'b0;
    if (check_count < MIN_CHECKS) begin
      error_count++;
      $error("kntb_ram_sp %0dx%0d: only %0d reads checked", DEPTH, WIDTH, check_count);
    end
    $display("kntb_ram_sp %0dx%0d: %0d reads checked, %0d mismatches", DEPTH, WIDTH, check_count,
             error_count);
    done = 1'b1;
  end

endmodule

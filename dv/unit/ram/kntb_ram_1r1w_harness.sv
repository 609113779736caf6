module kntb_ram_1r1w_harness #(
    parameter int DEPTH  = 256,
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
  localparam int MIN_COLLISIONS = CYCLES / 200;

  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data;
  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;

  // reference model
  logic [     WIDTH-1:0] expected        [    DEPTH];
  bit                    written         [    DEPTH];
  int                    hot_address     [HOT_COUNT];
  int                    check_count;
  int                    collision_count;

  kntb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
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
    int read_address;
    int write_address;
    bit read_pending;

    done = 1'b0;
    error_count = 0;
    check_count = 0;
    collision_count = 0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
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
        if (rd_data !== expected[read_address]) begin
          error_count++;
          if (error_count <= 10) begin
            $error("kntb_ram_1r1w %0dx%0d: address %0d read %h, expected %h", DEPTH, WIDTH,
                   read_address, rd_data, expected[read_address]);
          end
        end
      end

      // next operation, with the read checked against the contents before this write
      rd_en = $urandom_range(3) != 0;
      wr_en = $urandom_range(1) != 0;
      read_address = random_address();
      write_address = random_address();
      rd_addr = ADDR_WIDTH'(read_address);
      wr_addr = ADDR_WIDTH'(write_address);
      wr_data = random_word();
      read_pending = rd_en;
      if (rd_en && wr_en && read_address == write_address) begin
        read_pending = 1'b0;
        collision_count++;
      end
      if (wr_en) begin
        expected[write_address] = wr_data;
        written[write_address]  = 1'b1;
      end
    end

    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    if (check_count < MIN_CHECKS || collision_count < MIN_COLLISIONS) begin
      error_count++;
      $error("kntb_ram_1r1w %0dx%0d: only %0d reads checked and %0d collisions", DEPTH, WIDTH,
             check_count, collision_count);
    end
    $display("kntb_ram_1r1w %0dx%0d: %0d reads checked, %0d collisions, %0d mismatches", DEPTH,
             WIDTH, check_count, collision_count, error_count);
    done = 1'b1;
  end

endmodule

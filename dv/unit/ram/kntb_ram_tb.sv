module kntb_ram_tb;

  localparam int CYCLES = 20000;
  localparam int HARNESS_COUNT = 7;
  localparam int RESET_TRIALS = 20;

  logic                     clk = 1'b0;
  logic                     rst_async_n = 1'b1;
  logic                     rst_sync_n;
  logic [HARNESS_COUNT-1:0] harness_done;
  int                       harness_errors      [HARNESS_COUNT];
  int                       backdoor_errors = 0;
  int                       reset_errors = 0;
  logic                     reset_done = 1'b0;
  logic                     all_done;

  always #1 clk = ~clk;

  assign all_done = &harness_done && reset_done;

  // single-port arrays
  kntb_ram_sp_harness #(
      .DEPTH (128),
      .WIDTH (576),
      .CYCLES(CYCLES)
  ) u_sp_cell (
      .clk        (clk),
      .done       (harness_done[0]),
      .error_count(harness_errors[0])
  );

  kntb_ram_sp_harness #(
      .DEPTH (384),
      .WIDTH (100),
      .CYCLES(CYCLES)
  ) u_sp_tiled (
      .clk        (clk),
      .done       (harness_done[1]),
      .error_count(harness_errors[1])
  );

  kntb_ram_sp_harness #(
      .DEPTH (48),
      .WIDTH (72),
      .CYCLES(CYCLES)
  ) u_sp_flops (
      .clk        (clk),
      .done       (harness_done[2]),
      .error_count(harness_errors[2])
  );

  // one-read one-write arrays
  kntb_ram_1r1w_harness #(
      .DEPTH (256),
      .WIDTH (256),
      .CYCLES(CYCLES)
  ) u_rf_descriptor (
      .clk        (clk),
      .done       (harness_done[3]),
      .error_count(harness_errors[3])
  );

  kntb_ram_1r1w_harness #(
      .DEPTH (256),
      .WIDTH (56),
      .CYCLES(CYCLES)
  ) u_rf_segment (
      .clk        (clk),
      .done       (harness_done[4]),
      .error_count(harness_errors[4])
  );

  kntb_ram_1r1w_harness #(
      .DEPTH (96),
      .WIDTH (46),
      .CYCLES(CYCLES)
  ) u_rf_narrow (
      .clk        (clk),
      .done       (harness_done[5]),
      .error_count(harness_errors[5])
  );

  kntb_ram_1r1w_harness #(
      .DEPTH (64),
      .WIDTH (40),
      .CYCLES(CYCLES)
  ) u_rf_flops (
      .clk        (clk),
      .done       (harness_done[6]),
      .error_count(harness_errors[6])
  );

  kntb_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n (rst_sync_n)
  );

  task automatic backdoor_mismatch(input string array, input int address);
    backdoor_errors++;
    if (backdoor_errors <= 10) begin
      $error("%s: macro contents differ from the model at address %0d", array, address);
    end
  endtask

  // macro tiling, checked through the macros' own arrays
  for (genvar column = 0; column < 9; column++) begin : gen_cell_column
    initial begin
      wait (&harness_done);
      for (int address = 0; address < 128; address++) begin
        if (u_sp_cell.written[address] &&
            u_sp_cell.u_dut.gen_macro.gen_row[0].gen_column[column].gen_fakeram7_128x64.u_macro.memory[address]
            !== u_sp_cell.expected[address][column*64+:64]) begin
          backdoor_mismatch("cell bank", address);
        end
      end
    end
  end

  for (genvar row = 0; row < 6; row++) begin : gen_tiled_row
    for (genvar column = 0; column < 4; column++) begin : gen_tiled_column
      initial begin
        wait (&harness_done);
        for (int address = 0; address < 64; address++) begin
          if (u_sp_tiled.written[row*64+address] &&
              u_sp_tiled.u_dut.gen_macro.gen_row[row].gen_column[column].gen_fakeram7_64x25.u_macro.memory[address]
              !== u_sp_tiled.expected[row*64+address][column*25+:25]) begin
            backdoor_mismatch("tiled single-port", row * 64 + address);
          end
        end
      end
    end
  end

  for (genvar row = 0; row < 2; row++) begin : gen_descriptor_row
    for (genvar column = 0; column < 4; column++) begin : gen_descriptor_column
      initial begin
        wait (&harness_done);
        for (int address = 0; address < 128; address++) begin
          if (u_rf_descriptor.written[row*128+address] &&
              u_rf_descriptor.u_dut.gen_macro.gen_row[row].gen_column[column].gen_fakeregfile_128x64.u_macro.memory[address]
              !== u_rf_descriptor.expected[row*128+address][column*64+:64]) begin
            backdoor_mismatch("descriptor store", row * 128 + address);
          end
        end
      end
    end
  end

  // padding bits of a written word are zero
  for (genvar row = 0; row < 2; row++) begin : gen_segment_row
    initial begin
      wait (&harness_done);
      for (int address = 0; address < 128; address++) begin
        if (u_rf_segment.written[row*128+address] &&
            u_rf_segment.u_dut.gen_macro.gen_row[row].gen_column[0].gen_fakeregfile_128x64.u_macro.memory[address]
            !== {8'h00, u_rf_segment.expected[row*128+address]}) begin
          backdoor_mismatch("segment table", row * 128 + address);
        end
      end
    end
  end

  for (genvar row = 0; row < 3; row++) begin : gen_narrow_row
    initial begin
      wait (&harness_done);
      for (int address = 0; address < 32; address++) begin
        if (u_rf_narrow.written[row*32+address] &&
            u_rf_narrow.u_dut.gen_macro.gen_row[row].gen_column[0].gen_fakeregfile_32x46.u_macro.memory[address]
            !== u_rf_narrow.expected[row*32+address]) begin
          backdoor_mismatch("narrow register file", row * 32 + address);
        end
      end
    end
  end

  initial begin
    wait (&harness_done);
    for (int address = 0; address < 48; address++) begin
      if (u_sp_flops.written[address] &&
          u_sp_flops.u_dut.gen_flops.memory_q[address] !== u_sp_flops.expected[address]) begin
        backdoor_mismatch("single-port flops", address);
      end
    end
    for (int address = 0; address < 64; address++) begin
      if (u_rf_flops.written[address] &&
          u_rf_flops.u_dut.gen_flops.memory_q[address] !== u_rf_flops.expected[address]) begin
        backdoor_mismatch("one-read one-write flops", address);
      end
    end
  end

  task automatic reset_mismatch(input string what);
    reset_errors++;
    $error("reset synchronizer: %s", what);
  endtask

  // reset synchronizer: asserts at once, releases on the second rising edge
  initial begin
    #0.3 rst_async_n = 1'b0;
    #0.1;
    if (rst_sync_n !== 1'b0) begin
      reset_mismatch("output not low during reset");
    end
    repeat (3) @(posedge clk);
    for (int trial = 0; trial < RESET_TRIALS; trial++) begin
      @(negedge clk);
      #($urandom_range(900) * 1ps);
      rst_async_n = 1'b1;
      @(posedge clk);
      #0.1;
      if (rst_sync_n !== 1'b0) begin
        reset_mismatch("released after one edge");
      end
      @(posedge clk);
      #0.1;
      if (rst_sync_n !== 1'b1) begin
        reset_mismatch("not released after two edges");
      end
      repeat ($urandom_range(4)) @(posedge clk);
      #($urandom_range(1900) * 1ps);
      rst_async_n = 1'b0;
      #0.01;
      if (rst_sync_n !== 1'b0) begin
        reset_mismatch("assertion waited for the clock");
      end
      repeat ($urandom_range(3)) @(posedge clk);
    end
    reset_done = 1'b1;
  end

  // verdict
  initial begin
    string test_name;
    int total_errors;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "ram_unit";
    end
    $display("test %s", test_name);
    wait (all_done);
    #1;
    total_errors = backdoor_errors + reset_errors;
    for (int index = 0; index < HARNESS_COUNT; index++) begin
      total_errors += harness_errors[index];
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total_errors);
    end
    $finish;
  end

  initial begin
    #(CYCLES * 4ns);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule

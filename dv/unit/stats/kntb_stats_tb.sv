module kntb_stats_tb;
  import kntb_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned CARRY_CYCLES = 33000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam longint unsigned COUNT_MASK = (64'd1 << STATS_CNT_W) - 1;

  typedef struct {
    longint unsigned due;
    logic [REG_DATA_W-1:0] data;
    kntb_stats_rd_req_t req;
  } expect_read_t;

  logic clk;
  logic rst_n;

  logic [NUM_PORTS-1:0] egr_stats_valid;
  kntb_port_t [NUM_PORTS-1:0] egr_stats_source;
  logic [NUM_PORTS-1:0][STATS_BYTES_W-1:0] egr_stats_bytes;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_stats_stall;
  logic regs_stats_rd_valid;
  kntb_stats_rd_req_t regs_stats_rd_req;
  logic stats_regs_rd_valid;
  logic [REG_DATA_W-1:0] stats_regs_rd_data;

  kntb_stats u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .egr_stats_valid    (egr_stats_valid),
      .egr_stats_source   (egr_stats_source),
      .egr_stats_bytes    (egr_stats_bytes),
      .egr_stats_stall    (egr_stats_stall),
      .regs_stats_rd_valid(regs_stats_rd_valid),
      .regs_stats_rd_req  (regs_stats_rd_req),
      .stats_regs_rd_valid(stats_regs_rd_valid),
      .stats_regs_rd_data (stats_regs_rd_data)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // knobs of the current phase
  bit in_reset;
  int unsigned reset_cycles;
  bit first_cycle;
  longint unsigned preset_cycle;
  logic [STATS_CNT_W/2-1:0] preset_upper[NUM_PORTS][NUM_PORTS][3];
  bit carry_phase;
  int unsigned grant_percent;
  int unsigned stall_percent;
  int unsigned read_percent;

  // the testbench's own counters and high-word latches
  longint unsigned model_count[NUM_PORTS][NUM_PORTS][3];
  logic [STATS_CNT_W-REG_DATA_W-1:0] model_latch[STATS_READERS];
  expect_read_t expect_queue[$];
  longint unsigned cycle;
  int unsigned reads_checked;
  int unsigned high_reads;
  int unsigned upper_nonzero;
  int error_count;
  bit test_passed;

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void fail(input string message);
    error_count++;
    if (error_count <= ERROR_LIMIT) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void clear_model();
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        for (int counter = 0; counter < 3; counter++) begin
          model_count[source][dest][counter] = 0;
        end
      end
    end
    for (int reader = 0; reader < STATS_READERS; reader++) begin
      model_latch[reader] = '0;
    end
  endfunction

  // answer of one read from the model as it stands before this cycle's counts
  function automatic logic [REG_DATA_W-1:0] model_read(input kntb_stats_rd_req_t req);
    longint unsigned value;
    value = model_count[req.source][req.dest][req.counter];
    if (req.high) begin
      high_reads++;
      return REG_DATA_W'(model_latch[req.reader]);
    end
    model_latch[req.reader] = value[STATS_CNT_W-1:REG_DATA_W];
    if (value[STATS_CNT_W-1:REG_DATA_W] != 0) begin
      upper_nonzero++;
    end
    return value[REG_DATA_W-1:0];
  endfunction

  always @(posedge clk) begin
    cycle++;

    // answers
    if (expect_queue.size() != 0 && expect_queue[0].due == cycle) begin
      expect_read_t expected;
      expected = expect_queue.pop_front();
      if (!stats_regs_rd_valid) begin
        fail("read not answered in time");
      end else if (stats_regs_rd_data !== expected.data) begin
        fail($sformatf(
             "reader %0d, pair %0d to %0d, counter %0d, high %0d: got %h expected %h",
             expected.req.reader,
             expected.req.source,
             expected.req.dest,
             expected.req.counter,
             expected.req.high,
             stats_regs_rd_data,
             expected.data
             ));
      end
      reads_checked++;
    end else if (stats_regs_rd_valid !== 1'b0) begin
      fail("answer without a read");
    end

    // reset in mid-traffic: answers in flight are lost, every counter and
    // latch returns to zero, and what is presented in the first cycle after
    // release counts
    if (reset_cycles != 0) begin
      reset_cycles--;
      expect_queue.delete();
      in_reset = 1'b1;
      rst_n <= 1'b0;
      clear_model();
    end else begin
      if (in_reset) begin
        preset_cycle = cycle + 1;
      end
      in_reset = 1'b0;
      rst_n <= 1'b1;
    end

    // a read sees the counter as it stands one cycle after the request, so
    // the model takes the preset one cycle before the counters do
    if (cycle == preset_cycle) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          for (int counter = 0; counter < 3; counter++) begin
            preset_upper[source][dest][counter] =
                (source == 1 && dest == 2 && counter == STATS_BYTES) ?
                24'h00ffff : (STATS_CNT_W / 2)'($urandom);
            model_count[source][dest][counter] +=
                longint'(preset_upper[source][dest][counter]) << (STATS_CNT_W / 2);
          end
        end
      end
    end

    // reads see the counts of earlier cycles only
    regs_stats_rd_valid <= 1'b0;
    regs_stats_rd_req   <= kntb_stats_rd_req_t'($urandom);
    // the first cycle after a reset always carries a read and a grant
    first_cycle = cycle + 1 == preset_cycle;
    if (chance(read_percent) || first_cycle) begin
      kntb_stats_rd_req_t req;
      expect_read_t expected;
      req.reader = STATS_READER_W'(pick(0, STATS_READERS - 1));
      req.source = PORT_W'($urandom);
      req.dest = PORT_W'($urandom);
      req.counter = kntb_stats_counter_e'(pick(0, 2));
      req.high = chance(40);
      if (carry_phase) begin
        req.source  = PORT_W'(1);
        req.dest    = PORT_W'(2);
        req.counter = STATS_BYTES;
      end
      regs_stats_rd_valid <= 1'b1;
      regs_stats_rd_req   <= req;
      if (!in_reset) begin
        expected.due  = cycle + STATS_RD_LATENCY + 1;
        expected.req  = req;
        expected.data = model_read(req);
        expect_queue.push_back(expected);
      end
    end

    // counts
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      logic valid;
      logic [PORT_W-1:0] source;
      logic [STATS_BYTES_W-1:0] bytes;
      logic [NUM_PORTS-1:0] stall;

      valid  = chance(grant_percent) || first_cycle;
      source = PORT_W'($urandom);
      bytes  = chance(30) ? '0 : STATS_BYTES_W'(pick(4, MAX_PAYLOAD_BYTES));
      for (int other = 0; other < NUM_PORTS; other++) begin
        stall[other] = chance(stall_percent);
      end
      if (carry_phase) begin
        valid  = (dest == 2);
        source = PORT_W'(1);
        bytes  = STATS_BYTES_W'(MAX_PAYLOAD_BYTES);
      end
      if (!valid) begin
        bytes = '0;
      end
      egr_stats_valid[dest]  <= valid;
      egr_stats_source[dest] <= source;
      egr_stats_bytes[dest]  <= bytes;
      egr_stats_stall[dest]  <= stall;
      if (!in_reset) begin
        if (valid) begin
          model_count[source][dest][STATS_BYTES] =
              (model_count[source][dest][STATS_BYTES] + longint'(bytes)) & COUNT_MASK;
          model_count[source][dest][STATS_TLPS] =
              (model_count[source][dest][STATS_TLPS] + 1) & COUNT_MASK;
        end
        for (int other = 0; other < NUM_PORTS; other++) begin
          if (stall[other]) begin
            model_count[other][dest][STATS_STALLS] =
                (model_count[other][dest][STATS_STALLS] + 1) & COUNT_MASK;
          end
        end
      end
    end
  end

  // upper halves preset while they are still zero after a reset, so that
  // reads of the high word see nonzero values
  always @(negedge clk) begin
    if (cycle == preset_cycle + 1) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          for (int counter = 0; counter < 3; counter++) begin
            u_dut.count_q[source][dest][counter].high = preset_upper[source][dest][counter];
          end
        end
      end
    end
  end

  task automatic run_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_under_traffic();
    reset_cycles = 3;
    wait (in_reset);
    wait (!in_reset);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    rst_n = 1'b0;
    in_reset = 1'b1;
    reset_cycles = 4;
    preset_cycle = '1;
    carry_phase = 1'b0;
    grant_percent = 0;
    stall_percent = 0;
    read_percent = 0;
    egr_stats_valid = '0;
    egr_stats_source = '0;
    egr_stats_bytes = '0;
    egr_stats_stall = '0;
    regs_stats_rd_valid = 1'b0;
    regs_stats_rd_req = '0;
    cycle = 0;
    reads_checked = 0;
    high_reads = 0;
    upper_nonzero = 0;
    error_count = 0;
    test_passed = 1'b0;
    clear_model();

    // traffic and reads already run while reset is held, and are ignored
    grant_percent = 60;
    stall_percent = 20;
    read_percent  = 50;
    wait (!in_reset);

    run_cycles(RANDOM_CYCLES / 2);
    reset_under_traffic();
    run_cycles(RANDOM_CYCLES / 2);

    // 512 bytes per cycle on one pair carries into the upper half
    carry_phase  = 1'b1;
    read_percent = 100;
    run_cycles(CARRY_CYCLES);
    carry_phase  = 1'b0;
    read_percent = 0;
    run_cycles(STATS_RD_LATENCY + 2);

    if (model_count[1][2][STATS_BYTES] < (64'd1 << (STATS_CNT_W / 2))) begin
      fail("the byte counter never carried into its upper half");
    end
    if (model_count[1][2][STATS_BYTES] >> REG_DATA_W == 64'h00ff) begin
      fail("the byte counter never carried into its high word");
    end
    if (upper_nonzero == 0 || high_reads == 0) begin
      fail("no read saw a nonzero upper word");
    end
    if (expect_queue.size() != 0) begin
      fail("reads left unanswered");
    end

    $display("%0d reads checked, %0d of the high word, byte counter of pair 1 to 2 at %0d",
             reads_checked, high_reads, model_count[1][2][STATS_BYTES]);
    $display("%0d errors", error_count);
    if (error_count == 0) begin
      test_passed = 1'b1;
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", error_count);
    end
  end

  final begin
    if (!test_passed && error_count == 0) begin
      $display("TEST FAILED");
    end
  end

endmodule

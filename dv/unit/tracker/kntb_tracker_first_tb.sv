module kntb_tracker_first_tb;
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  typedef logic [INDEX_W-1:0] index_t;

  logic clk;
  logic rst_n;
  logic alloc_fire;
  index_t alloc_index;
  index_t alloc_first;
  logic alloc_active;
  kntb_port_t alloc_source;
  logic alloc_last;
  logic leave_valid;
  logic leave_by_lookup;
  index_t lookup_index;
  index_t engine_index;
  logic [NUM_PORTS-1:0] open_chain;
  index_t open_first[NUM_PORTS];
  logic [NUM_PORTS-1:0] cancel_open;
  logic release_valid;
  index_t release_index;
  logic [TRK_GEN_W-1:0] release_generation;
  logic [ENTRIES-1:0] retained;
  logic uncharge_valid;
  kntb_port_t uncharge_source;
  kntb_port_t end_source;
  logic stage_valid_q;
  index_t stage_index_q;
  logic stage_uncharge_valid_q;
  kntb_port_t stage_uncharge_source_q;
  logic retain;
  logic retain_q;
  logic push_valid_q;
  index_t push_index_q;
  logic [TRK_GEN_W-1:0] push_generation_q;
  logic end_valid_q;
  index_t end_index_q;
  logic [$clog2(TRK_RETURN_DEPTH+1)-1:0] return_count_q;
  logic [ENTRIES-1:0] return_listed;
  logic [ENTRIES-1:0] ending;
  logic [ENTRIES-1:0] retain_charged_q;
  logic [TRK_W:0] end_uncharge_q[NUM_PORTS];
  logic charge_uncharge_valid;
  kntb_port_t charge_uncharge_source;
  index_t entry_first_q[ENTRIES];
  logic [TRK_LIVE_W-1:0] live_q[ENTRIES];
  logic [ENTRIES-1:0] live_pending;

  kntb_tracker_first #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .alloc_fire             (alloc_fire),
      .alloc_index            (alloc_index),
      .alloc_first            (alloc_first),
      .alloc_active           (alloc_active),
      .leave_valid            (leave_valid),
      .leave_by_lookup        (leave_by_lookup),
      .lookup_index           (lookup_index),
      .engine_index           (engine_index),
      .open_chain             (open_chain),
      .open_first             (open_first),
      .cancel_open            (cancel_open),
      .release_valid          (release_valid),
      .release_index          (release_index),
      .release_generation     (release_generation),
      .retained               (retained),
      .uncharge_valid         (uncharge_valid),
      .uncharge_source        (uncharge_source),
      .end_source             (end_source),
      .stage_valid_q          (stage_valid_q),
      .stage_index_q          (stage_index_q),
      .stage_uncharge_valid_q (stage_uncharge_valid_q),
      .stage_uncharge_source_q(stage_uncharge_source_q),
      .retain                 (retain),
      .retain_q               (retain_q),
      .push_valid_q           (push_valid_q),
      .push_index_q           (push_index_q),
      .push_generation_q      (push_generation_q),
      .end_valid_q            (end_valid_q),
      .end_index_q            (end_index_q),
      .return_count_q         (return_count_q),
      .return_listed          (return_listed),
      .ending                 (ending),
      .retain_charged_q       (retain_charged_q),
      .end_uncharge_q         (end_uncharge_q),
      .charge_uncharge_valid  (charge_uncharge_valid),
      .charge_uncharge_source (charge_uncharge_source),
      .entry_first_q          (entry_first_q),
      .live_q                 (live_q),
      .live_pending           (live_pending)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  localparam int STREAM_CYCLES = 64;
  localparam int STREAM_SOURCE = 0;

  int errors;
  int uncharged[NUM_PORTS];
  int returned[ENTRIES];
  int source_of[ENTRIES];
  int first_of[ENTRIES];
  bit read_ended[ENTRIES];

  function automatic void error(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  // The entry state follows the tracker. A retained entry stays held until it is returned, and
  // it is returned only after its read has ended.
  always @(posedge clk) begin
    if (rst_n) begin
      if (end_valid_q) begin
        returned[end_index_q]++;
        if (!retained[end_index_q]) error($sformatf("entry %0d returned while not held", end_index_q));
        if (!read_ended[end_index_q]) begin
          error($sformatf("entry %0d returned before its read ended", end_index_q));
        end
        retained[end_index_q] <= 1'b0;
      end
      if (retain) retained[stage_index_q] <= 1'b1;
      if (push_valid_q && first_of[push_index_q] == int'(push_index_q) &&
          !read_ended[push_index_q]) begin
        error($sformatf("first entry %0d written to the free FIFO while its read is alive",
                        push_index_q));
      end
    end
  end

  assign end_source = kntb_port_t'(source_of[end_index_q]);

  always @(posedge clk) begin
    if (rst_n && charge_uncharge_valid) uncharged[charge_uncharge_source]++;
  end

  // a cancelled chain is closed from the next cycle on, as the allocation unit does
  task automatic idle();
    @(negedge clk);
    open_chain = open_chain & ~cancel_open;
    alloc_fire = 1'b0;
    leave_valid = 1'b0;
    release_valid = 1'b0;
    uncharge_valid = 1'b0;
    cancel_open = '0;
  endtask

  // sub-request of a read, as the allocation writes it
  task automatic allocate(int source, int index, int first, bit last);
    alloc_fire = 1'b1;
    alloc_index = index_t'(index);
    alloc_first = index_t'(first);
    alloc_active = 1'b1;
    alloc_source = kntb_port_t'(source);
    alloc_last = last;
    source_of[index] = source;
    first_of[index] = first;
    if (index == first) begin
      open_chain[source] = 1'b1;
      open_first[source] = index_t'(first);
    end
    idle();
    if (last) open_chain[source] = 1'b0;
  endtask

  // an entry that stops being active and is released in the same cycle
  function automatic void finish(int index);
    leave_valid = 1'b1;
    leave_by_lookup = 1'b1;
    lookup_index = index_t'(index);
    release_valid = 1'b1;
    release_index = index_t'(index);
    release_generation = 2'b01;
    uncharge_valid = 1'b1;
    uncharge_source = kntb_port_t'(source_of[index]);
  endfunction

  function automatic void cancel(int source);
    cancel_open[source] = 1'b1;
  endfunction

  task automatic expect_returns(int first_a, int first_b, string what);
    repeat (12) idle();
    if (returned[first_a] != 1 || returned[first_b] != 1) begin
      error($sformatf("%s: entries %0d and %0d returned %0d and %0d times", what, first_a, first_b,
                      returned[first_a], returned[first_b]));
    end
    if (retained[first_a] || retained[first_b]) error($sformatf("%s: a first entry is still held",
                                                                what));
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    alloc_fire = 1'b0;
    alloc_index = '0;
    alloc_first = '0;
    alloc_active = 1'b0;
    alloc_source = '0;
    alloc_last = 1'b0;
    leave_valid = 1'b0;
    leave_by_lookup = 1'b0;
    lookup_index = '0;
    engine_index = '0;
    open_chain = '0;
    for (int source = 0; source < NUM_PORTS; source++) open_first[source] = '0;
    cancel_open = '0;
    release_valid = 1'b0;
    release_index = '0;
    release_generation = '0;
    retained = '0;
    uncharge_valid = 1'b0;
    uncharge_source = '0;
    foreach (uncharged[source]) uncharged[source] = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      returned[entry] = 0;
      source_of[entry] = 0;
      first_of[entry] = -1;
      read_ended[entry] = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle();

    // Read A of source 0 has entries 0 and 1 and is fully issued. Read B of source 2 has
    // entries 2 and 3 and is still being issued. Both first entries are held.
    allocate(0, 0, 0, 1'b0);
    allocate(0, 1, 0, 1'b1);
    allocate(2, 2, 2, 1'b0);
    allocate(2, 3, 2, 1'b0);
    finish(0);
    idle();
    finish(2);
    idle();
    idle();
    if (retained != 16'h0005) error($sformatf("held entries %b, expected 0 and 2", retained));

    // B's last entry stops with its chain open, then the last entry of A stops in the cycle
    // that B's chain is cancelled, so both reads end together
    finish(3);
    idle();
    finish(1);
    cancel(2);
    read_ended[0] = 1'b1;
    read_ended[2] = 1'b1;
    idle();
    expect_returns(0, 2, "leave and cancel in one cycle");

    // A leave and a cancel of the same read in one cycle end it once, and a cancel in the
    // cycle after its leave does not end it again
    allocate(3, 4, 4, 1'b0);
    allocate(3, 5, 4, 1'b0);
    allocate(0, 6, 6, 1'b0);
    allocate(0, 7, 6, 1'b0);
    finish(4);
    idle();
    finish(6);
    idle();
    finish(5);
    cancel(3);
    read_ended[4] = 1'b1;
    idle();
    finish(7);
    read_ended[6] = 1'b1;
    idle();
    cancel(0);
    idle();
    expect_returns(4, 6, "leave with cancel, then cancel after leave");

    // three reads end in one cycle, by a leave and by the cancels of two chains
    allocate(0, 8, 8, 1'b0);
    allocate(0, 9, 8, 1'b1);
    allocate(2, 10, 10, 1'b0);
    allocate(2, 11, 10, 1'b0);
    allocate(3, 12, 12, 1'b0);
    allocate(3, 13, 12, 1'b0);
    finish(8);
    idle();
    finish(10);
    idle();
    finish(12);
    idle();
    finish(11);
    idle();
    finish(13);
    idle();
    finish(9);
    cancel(2);
    cancel(3);
    read_ended[8] = 1'b1;
    read_ended[10] = 1'b1;
    read_ended[12] = 1'b1;
    idle();
    expect_returns(8, 10, "three reads in one cycle");
    if (returned[12] != 1) error($sformatf("entry 12 returned %0d times", returned[12]));

    // A held first entry of source 3 is returned while another entry is uncharged in every
    // cycle. Its owed uncharge must still reach the counts, within three cycles of the return
    // since nothing else is owed to source 3, and no uncharge may be lost or repeated.
    begin
      int expected[NUM_PORTS];
      int source_3_before;
      longint cycle_count;
      longint returned_at;
      longint uncharged_at;
      repeat (4) idle();
      foreach (expected[source]) expected[source] = uncharged[source];
      allocate(3, 14, 14, 1'b0);
      allocate(3, 15, 14, 1'b1);
      finish(14);
      idle();
      idle();
      if (!retained[14]) error("entry 14 not held for its read");
      source_3_before = uncharged[3];
      returned_at = -1;
      uncharged_at = -1;
      for (cycle_count = 0; cycle_count < STREAM_CYCLES; cycle_count++) begin
        if (cycle_count == 0) begin
          finish(15);
          read_ended[14] = 1'b1;
          expected[3] += 2;
        end else begin
          uncharge_valid = 1'b1;
          uncharge_source = kntb_port_t'(STREAM_SOURCE);
          expected[STREAM_SOURCE]++;
        end
        idle();
        if (end_valid_q && end_index_q == index_t'(14)) returned_at = cycle_count;
        if (returned_at >= 0 && uncharged_at < 0 && uncharged[3] == source_3_before + 2) begin
          uncharged_at = cycle_count;
        end
      end
      if (returned_at < 0) begin
        error("entry 14 not returned during the stream of uncharges");
      end else if (uncharged_at < 0 || uncharged_at - returned_at > 3) begin
        error($sformatf("uncharge of returned entry 14 %s, returned %0d cycles into the stream",
                        (uncharged_at < 0) ? "never applied during the stream" :
                        $sformatf("applied %0d cycles after its return", uncharged_at - returned_at),
                        returned_at));
      end
      repeat (8) idle();
      foreach (expected[source]) begin
        if (uncharged[source] != expected[source]) begin
          error($sformatf("source %0d: %0d uncharges, expected %0d", source, uncharged[source],
                          expected[source]));
        end
      end
      if (returned[14] != 1) error($sformatf("entry 14 returned %0d times", returned[14]));
    end

    // The last sub-request of read E of source 2 is allocated in the cycle in which the only
    // other active entry of the read stops, and the last sub-request of read F of source 0 in
    // the cycle in which its first entry stops and is released. Each read is still alive in
    // the next cycle, when its chain is closed and the new entry is not yet in its count.
    repeat (4) idle();
    for (int entry = 0; entry < 5; entry++) begin
      returned[entry] = 0;
      read_ended[entry] = 1'b0;
    end
    allocate(2, 0, 0, 1'b0);
    allocate(2, 1, 0, 1'b0);
    finish(0);
    idle();
    finish(1);
    allocate(2, 2, 0, 1'b1);
    repeat (4) idle();
    if (!retained[0]) error("read E ended while its last sub-request was active");
    if (returned[0] != 0) error("entry 0 returned before read E ended");
    allocate(0, 3, 3, 1'b0);
    finish(3);
    allocate(0, 4, 3, 1'b1);
    repeat (4) idle();
    if (!retained[3]) error("first entry of read F not held for its last sub-request");
    finish(2);
    read_ended[0] = 1'b1;
    idle();
    finish(4);
    read_ended[3] = 1'b1;
    idle();
    expect_returns(0, 3, "allocation in the cycle of a leave");

    foreach (returned[entry]) begin
      if (returned[entry] > 1) error($sformatf("entry %0d returned %0d times", entry,
                                               returned[entry]));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("first entry test failed");
    end
    $finish;
  end

endmodule

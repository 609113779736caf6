module kntb_tracker_tb;
  import kntb_pkg::*;

  localparam int unsigned PORT = 1;
  localparam int unsigned ENTRIES = TRK_ENTRIES;
  localparam int unsigned RESERVED = TRK_RESERVED_PER_SOURCE;
  localparam int unsigned SHARED = ENTRIES - (NUM_PORTS - 1) * RESERVED;
  localparam int unsigned RANDOM_CYCLES = 20000;

  logic clk;
  logic rst_n;
  kntb_cfg_t regs_trk_cfg;
  logic [NUM_PORTS-1:0] trk_egr_avail;
  kntb_trk_tag_t trk_egr_free_tag;
  logic egr_trk_alloc_valid;
  kntb_trk_entry_t egr_trk_alloc_entry;
  logic ing_trk_lookup_valid;
  logic trk_ing_lookup_ready;
  kntb_tlp_hdr_t ing_trk_lookup_hdr;
  logic trk_ing_result_valid;
  kntb_trk_result_t trk_ing_result;
  kntb_err_event_t trk_regs_err;

  kntb_tracker #(
      .PORT(PORT)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_trk_cfg        (regs_trk_cfg),
      .trk_egr_avail       (trk_egr_avail),
      .trk_egr_free_tag    (trk_egr_free_tag),
      .egr_trk_alloc_valid (egr_trk_alloc_valid),
      .egr_trk_alloc_entry (egr_trk_alloc_entry),
      .ing_trk_lookup_valid(ing_trk_lookup_valid),
      .trk_ing_lookup_ready(trk_ing_lookup_ready),
      .ing_trk_lookup_hdr  (ing_trk_lookup_hdr),
      .trk_ing_result_valid(trk_ing_result_valid),
      .trk_ing_result      (trk_ing_result),
      .trk_regs_err        (trk_regs_err)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // reference model of the entries
  typedef struct {
    bit active;
    bit [1:0] generation;
    bit short_tag;
    int source;
    bit [15:0] requester_id;
    bit [9:0] tag;
    int next_byte;
    int remaining;
    int end_byte;
    int rcb;
  } model_entry_t;

  typedef struct {
    bit hit;
    kntb_trk_result_t result;
    kntb_tlp_hdr_t hdr;
  } expect_t;

  model_entry_t model[ENTRIES];
  int used[NUM_PORTS];
  expect_t expected[$];
  int release_now[$];
  int release_next[$];
  int errors;
  int hits;
  int misses;
  int allocs;
  int last_index;
  bit stop_lookups;
  bit stop_allocs;
  int alloc_only_source;
  int lookup_only_index;

  function automatic bit [1:0] next_generation(bit [1:0] generation);
    return generation == 2'b11 ? 2'b01 : generation + 2'b01;
  endfunction

  function automatic bit model_avail(int source);
    int shared_used;
    shared_used = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (used[s] > RESERVED) shared_used += used[s] - RESERVED;
    end
    if (source == PORT) return 1'b0;
    return used[source] < RESERVED || shared_used < SHARED;
  endfunction

  // byte count and first byte of a read, from its length and byte enables
  function automatic void read_extent(input int length, input bit [3:0] first_be,
                                      input bit [3:0] last_be, output int first_skip,
                                      output int byte_count);
    int low;
    int high;
    if (length == 1) begin
      if (first_be == 4'b0000) begin
        first_skip = 0;
        byte_count = 1;
        return;
      end
      low = 0;
      while (!first_be[low]) low++;
      high = 3;
      while (!first_be[high]) high--;
      first_skip = low;
      byte_count = high - low + 1;
      return;
    end
    low = 0;
    while (!first_be[low]) low++;
    high = 3;
    while (!last_be[high]) high--;
    first_skip = low;
    byte_count = length * 4 - low - (3 - high);
  endfunction

  function automatic void error(string message);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  // egress side: one new read
  task automatic drive_alloc(int source);
    int length;
    int dw_addr;
    bit [3:0] first_be;
    bit [3:0] last_be;
    int first_skip;
    int byte_count;
    kntb_trk_entry_t entry;
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2, 3, 4: length = 1;
      5: length = 1024;
      default: length = $urandom_range(2, 128);
    endcase
    dw_addr  = $urandom_range(0, 1024 - length);
    first_be = (length == 1) ? 4'($urandom) : 4'($urandom_range(1, 15));
    last_be  = (length == 1) ? 4'b0000 : 4'($urandom_range(1, 15));
    if (length == 1 && ($urandom_range(0, 1) == 1)) first_be = 4'b1111;
    if (length > 1 && ($urandom_range(0, 1) == 1)) begin
      first_be = 4'b1111;
      last_be  = 4'b1111;
    end
    read_extent(length, first_be, last_be, first_skip, byte_count);
    entry.source = kntb_port_t'(source);
    entry.requester_id = 16'($urandom);
    entry.tag = 10'($urandom);
    entry.lower_addr = 7'(dw_addr * 4 + first_skip);
    entry.byte_count = 13'(byte_count);
    entry.attr = 3'($urandom);
    entry.tc = 3'($urandom);
    egr_trk_alloc_valid = 1'b1;
    egr_trk_alloc_entry = entry;
  endtask

  task automatic record_alloc();
    int index;
    int first_skip;
    int byte_count;
    index = int'(trk_egr_free_tag.index);
    if (model[index].active) error($sformatf("free tag %0d is active", index));
    if (trk_egr_free_tag.generation != model[index].generation) begin
      error($sformatf(
            "free tag %0d generation %0d, model %0d",
            index,
            trk_egr_free_tag.generation,
            model[index].generation
            ));
    end
    if (trk_egr_free_tag.generation == 2'b00) error("generation 00 offered");
    model[index].active = 1'b1;
    model[index].short_tag = $urandom_range(0, 3) == 0;
    model[index].source = int'(egr_trk_alloc_entry.source);
    model[index].requester_id = egr_trk_alloc_entry.requester_id;
    model[index].tag = egr_trk_alloc_entry.tag;
    model[index].remaining = int'(egr_trk_alloc_entry.byte_count);
    model[index].next_byte = int'(egr_trk_alloc_entry.lower_addr);
    model[index].end_byte = model[index].next_byte + model[index].remaining;
    model[index].rcb = ($urandom_range(0, 1) == 1) ? 128 : 64;
    used[model[index].source]++;
    allocs++;
  endtask

  function automatic bit [9:0] wire_tag(int index);
    if (model[index].short_tag) return 10'(index);
    return {model[index].generation, 8'(index)};
  endfunction

  // ingress side: the next piece of an outstanding read, split at rcb boundaries
  task automatic drive_piece(int index);
    kntb_tlp_hdr_t hdr;
    expect_t item;
    int boundary;
    int piece_end;
    int dw_first;
    int dw_end;
    int delivered;
    hdr = '0;
    hdr.tlp_type = TLP_CPLD;
    hdr.tag = wire_tag(index);
    hdr.requester_id = 16'($urandom);
    hdr.completer_id = 16'($urandom);
    hdr.poisoned = $urandom_range(0, 15) == 0;
    hdr.byte_count = 13'(model[index].remaining);
    hdr.lower_addr = 7'(model[index].next_byte);
    hdr.cpl_status = CPL_SC;
    boundary = (model[index].next_byte / model[index].rcb + 1 + $urandom_range(0, 2)) *
        model[index].rcb;
    if (boundary < model[index].end_byte && $urandom_range(0, 3) != 0) begin
      piece_end = boundary;
    end else begin
      piece_end = ((model[index].end_byte + 3) / 4) * 4;
    end
    dw_first = model[index].next_byte / 4;
    dw_end = (piece_end + 3) / 4;
    hdr.length = 10'(dw_end - dw_first);
    item.hit = 1'b1;
    if ($urandom_range(0, 40) == 0) begin
      hdr.tlp_type = TLP_CPL;
      hdr.length = '0;
      hdr.cpl_status = ($urandom_range(0, 1) == 1) ? CPL_UR : CPL_CA;
      delivered = model[index].remaining;
    end else begin
      delivered = dw_end * 4 - model[index].next_byte;
      if (delivered > model[index].remaining) delivered = model[index].remaining;
    end
    item.result.hit = 1'b1;
    item.result.source = kntb_port_t'(model[index].source);
    item.result.requester_id = model[index].requester_id;
    item.result.tag = model[index].tag;
    item.result.byte_count = hdr.byte_count;
    item.result.lower_addr = hdr.lower_addr;
    model[index].remaining -= delivered;
    model[index].next_byte += delivered;
    item.result.last = model[index].remaining == 0 || hdr.cpl_status != CPL_SC;
    item.hdr = hdr;
    if (item.result.last) begin
      model[index].active = 1'b0;
      release_now.push_back(index);
    end
    expected.push_back(item);
    ing_trk_lookup_valid = 1'b1;
    ing_trk_lookup_hdr   = hdr;
    hits++;
  endtask

  // ingress side: a completion no entry expects
  task automatic drive_unexpected(int index);
    kntb_tlp_hdr_t hdr;
    expect_t item;
    hdr = '0;
    hdr.tlp_type = TLP_CPLD;
    hdr.length = 10'($urandom_range(1, 32));
    hdr.byte_count = 13'($urandom_range(1, 4096));
    hdr.lower_addr = 7'($urandom);
    hdr.cpl_status = CPL_SC;
    hdr.tag = {2'($urandom_range(1, 3)), 8'(index)};
    if (model[index].active) begin
      case ($urandom_range(
          0, 2
      ))
        0: begin
          hdr.tag = {
            model[index].generation == 2'b11 ? 2'b01 : model[index].generation + 2'b01, 8'(index)
          };
          hdr.byte_count = 13'(model[index].remaining);
        end
        1: begin
          hdr.tag = wire_tag(index);
          hdr.byte_count = 13'(model[index].remaining + $urandom_range(1, 8));
        end
        default: begin
          hdr.tag = wire_tag(index);
          hdr.byte_count = 13'(model[index].remaining);
          hdr.tlp_type = TLP_CPL;
          hdr.length = '0;
        end
      endcase
    end else if (($urandom_range(0, 1) == 1)) begin
      hdr.tag = 10'(index);
    end
    item.hit = 1'b0;
    item.result = '0;
    item.result.byte_count = hdr.byte_count;
    item.result.lower_addr = hdr.lower_addr;
    item.hdr = hdr;
    expected.push_back(item);
    ing_trk_lookup_valid = 1'b1;
    ing_trk_lookup_hdr   = hdr;
    misses++;
  endtask

  function automatic int pick_active();
    int start;
    start = $urandom_range(0, ENTRIES - 1);
    for (int offset = 0; offset < ENTRIES; offset++) begin
      if (model[(start+offset)%ENTRIES].active) return (start + offset) % ENTRIES;
    end
    return -1;
  endfunction

  // result checks, in order
  always @(posedge clk) begin
    if (rst_n && trk_ing_result_valid) begin
      if (expected.size() == 0) begin
        error("result with no lookup outstanding");
      end else begin
        expect_t item;
        item = expected.pop_front();
        if (trk_ing_result.hit !== item.hit) begin
          error($sformatf("tag %h hit %b, expected %b", item.hdr.tag, trk_ing_result.hit, item.hit
                ));
        end else if (item.hit && trk_ing_result !== item.result) begin
          error($sformatf("tag %h result %p, expected %p", item.hdr.tag, trk_ing_result, item.result
                ));
        end
        if (trk_regs_err.valid) begin
          error($sformatf("tag %h error event from the tracker, misses are logged by the ingress",
                          item.hdr.tag));
        end
      end
    end else if (rst_n && trk_regs_err.valid) begin
      error("error event from the tracker");
    end
  end

  // one cycle: check the registered avail, drive, then apply the cycle to the model
  task automatic cycle();
    int index;
    int source;
    @(negedge clk);
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (trk_egr_avail[s] !== model_avail(s)) begin
        error($sformatf(
              "avail[%0d] %b, model %b (used %0d %0d %0d %0d)",
              s,
              trk_egr_avail[s],
              model_avail(
                  s
              ),
              used[0],
              used[1],
              used[2],
              used[3]
              ));
      end
    end
    egr_trk_alloc_valid  = 1'b0;
    ing_trk_lookup_valid = 1'b0;
    if (!stop_allocs && $urandom_range(0, 2) != 0) begin
      source = alloc_only_source >= 0 ? alloc_only_source : $urandom_range(0, NUM_PORTS - 1);
      if (trk_egr_avail[source]) drive_alloc(source);
    end
    if (!stop_lookups && trk_ing_lookup_ready && $urandom_range(0, 3) != 0) begin
      if (lookup_only_index >= 0) begin
        if (model[lookup_only_index].active) drive_piece(lookup_only_index);
      end else if ($urandom_range(0, 9) == 0) begin
        drive_unexpected($urandom_range(0, ENTRIES - 1));
      end else begin
        index = (last_index >= 0 && model[last_index].active && $urandom_range(0, 2) == 0) ?
            last_index : pick_active();
        if (index >= 0) begin
          drive_piece(index);
          last_index = index;
        end
      end
    end
    @(posedge clk);
    #0;
    foreach (release_next[i]) begin
      used[model[release_next[i]].source]--;
      model[release_next[i]].generation = next_generation(model[release_next[i]].generation);
    end
    release_next = release_now;
    release_now  = {};
    if (egr_trk_alloc_valid) record_alloc();
  endtask

  int source_total;

  initial begin
    errors = 0;
    hits = 0;
    misses = 0;
    allocs = 0;
    last_index = -1;
    stop_lookups = 1'b0;
    stop_allocs = 1'b0;
    alloc_only_source = -1;
    lookup_only_index = -1;
    regs_trk_cfg = '0;
    egr_trk_alloc_valid = 1'b0;
    egr_trk_alloc_entry = '0;
    ing_trk_lookup_valid = 1'b0;
    ing_trk_lookup_hdr = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      model[i].active = 1'b0;
      model[i].generation = 2'b01;
    end
    for (int s = 0; s < NUM_PORTS; s++) used[s] = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // random allocation with interleaved split completions
    repeat (RANDOM_CYCLES) cycle();

    // drain, then exhaust the shared pool from one source
    stop_allocs = 1'b1;
    while (pick_active() >= 0) cycle();
    repeat (4) cycle();
    stop_allocs = 1'b0;
    stop_lookups = 1'b1;
    alloc_only_source = 0;
    while (trk_egr_avail[0] || used[0] == 0) cycle();
    if (used[0] != RESERVED + SHARED) begin
      error($sformatf("source 0 took %0d entries, expected %0d", used[0], RESERVED + SHARED));
    end
    if (!trk_egr_avail[2] || !trk_egr_avail[3]) error("reserved sources refused after exhaustion");
    alloc_only_source = 2;
    repeat (3 * RESERVED) cycle();
    if (used[2] != RESERVED) error($sformatf("source 2 took %0d entries", used[2]));
    alloc_only_source = 3;
    repeat (3 * RESERVED) cycle();
    if (used[3] != RESERVED) error($sformatf("source 3 took %0d entries", used[3]));
    source_total = used[0] + used[2] + used[3];
    if (source_total != ENTRIES)
      error($sformatf("%0d entries allocated at exhaustion", source_total));

    // source 2 gives back one reserved entry while source 0 holds the whole shared pool
    stop_allocs  = 1'b1;
    stop_lookups = 1'b0;
    for (int i = 0; i < ENTRIES && lookup_only_index < 0; i++) begin
      if (model[i].active && model[i].source == 2) lookup_only_index = i;
    end
    while (model[lookup_only_index].active) cycle();
    lookup_only_index = -1;
    stop_lookups = 1'b1;
    repeat (4) cycle();
    if (used[0] != RESERVED + SHARED || used[2] != RESERVED - 1) begin
      error($sformatf("source 0 holds %0d and source 2 %0d after one release", used[0], used[2]));
    end

    // drain from full with random pieces
    stop_allocs  = 1'b1;
    stop_lookups = 1'b0;
    while (pick_active() >= 0) cycle();
    stop_lookups = 1'b1;
    repeat (6) cycle();
    if (expected.size() != 0) error($sformatf("%0d results missing", expected.size()));
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (used[s] != 0) error($sformatf("source %0d still holds %0d", s, used[s]));
    end

    $display("allocations %0d, matched pieces %0d, unexpected %0d", allocs, hits, misses);
    if (errors == 0 && allocs > 1000 && misses > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("tracker test failed");
    end
    $finish;
  end

endmodule

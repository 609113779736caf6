`timescale 1ns / 1ps

module kntb_reseg_tb;

  import kntb_pkg::*;
  import kntb_sched_pkg::*;

  localparam int unsigned HEADS = 4000;
  localparam int unsigned JOIN_ROUNDS = 600;
  localparam int unsigned OLD_TAIL_SLOTS = 8;
  localparam int unsigned RATE_READS = 16;

  logic clk;
  logic rst_n;
  logic [2:0] max_payload;
  logic [2:0] max_read;
  logic rcb_128;
  logic [NUM_CLASSES-1:0] load;
  logic [NUM_CLASSES-1:0] advance;
  kntb_head_t [NUM_CLASSES-1:0] head;
  kntb_reseg_piece_t [NUM_CLASSES-1:0] piece;
  logic [NUM_CLASSES-1:0][DATA_NEED_W-1:0] data_need;
  logic [NUM_CLASSES-1:0][COST_W-1:0] cost;
  kntb_read_span_t [NUM_CLASSES-1:0] read_span;
  logic [NUM_CLASSES-1:0] hold;
  logic [NUM_CLASSES-1:0] grant;
  logic [NUM_CLASSES-1:0] flush;
  logic [NUM_CLASSES-1:0] tail_taken;
  logic [NUM_CLASSES-1:0] pop;
  logic [NUM_CLASSES-1:0] tail_free_valid;
  kntb_desc_idx_t [NUM_CLASSES-1:0] tail_free_idx;
  logic [NUM_CLASSES-1:0] tail_held;
  logic [NUM_CLASSES-1:0] marked;
  logic [NUM_CLASSES-1:0] drop;
  logic [NUM_CLASSES-1:0] armed;
  logic [NUM_CLASSES-1:0] second_valid;
  kntb_head_t [NUM_CLASSES-1:0] second;
  logic [NUM_CLASSES-1:0] part_busy;
  int busy_percent;
  int busy_held_cycles;
  int partial_pieces;

  for (genvar cls = int'(CLS_NP); cls <= int'(CLS_CPL); cls++) begin : g_piece
    kntb_reseg_piece #(
        .CLASS(kntb_class_e'(cls))
    ) u_piece (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_reseg_max_payload(max_payload),
      .ctl_reseg_max_read   (max_read),
      .ctl_reseg_rcb_128    (rcb_128),
      .prefetch_reseg_load  (load[cls]),
      .prefetch_reseg_head  (head[cls]),
      .sched_reseg_advance  (advance[cls]),
      .sched_reseg_grant    (grant[cls]),
      .sched_reseg_flush    (flush[cls]),
      .sched_reseg_tail_taken(tail_taken[cls]),
      .sched_reseg_marked   (marked[cls]),
      .sched_reseg_drop     (drop[cls]),
      .sched_reseg_armed    (armed[cls]),
      .prefetch_reseg_second_valid(second_valid[cls]),
      .prefetch_reseg_second(second[cls]),
      .issue_reseg_part_busy(part_busy[cls]),
      .reseg_piece          (piece[cls]),
      .reseg_data_need      (data_need[cls]),
      .reseg_cost           (cost[cls]),
      .reseg_read_span      (read_span[cls]),
      .reseg_hold           (hold[cls]),
      .reseg_pop            (pop[cls]),
      .reseg_tail_free_valid(tail_free_valid[cls]),
      .reseg_tail_free_idx  (tail_free_idx[cls]),
      .reseg_tail_held      (tail_held[cls])
    );
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // a partial free still owed by the data side holds back every tail free of the source; it changes
  // at the clock edge, so a take decided at the falling edge sees the free it takes
  always @(posedge clk) begin
    part_busy[CLS_CPL] <= busy_percent > 0 && $urandom_range(99) < busy_percent;
  end

  always @(posedge clk) begin
    if (rst_n && part_busy[CLS_CPL] && tail_held[CLS_CPL]) busy_held_cycles++;
    if (rst_n && part_busy[CLS_CPL] && tail_free_valid[CLS_CPL])
      fail("tail free offered while a partial free is owed");
  end

  typedef struct {
    int addr;
    int dws;
    logic [3:0] first_be;
    logic [3:0] last_be;
    int sub_bytes;
    int reserve_cells;
  } tb_sub_t;

  typedef struct {
    int dws;
    int byte_count;
    int lower_addr;
    int first_dw;
    int first_cell;
    int num_cells;
  } tb_cpl_piece_t;

  int checked_subs;
  int checked_pieces;
  int shifted_pieces;
  int split_reads;
  int split_completions;
  int early_pops;
  int quick_joins;

  string round_name;

  task automatic fail(input string message);
    $error("%s%s", round_name, message);
    $display("TEST FAILED");
    $fatal(1);
  endtask

  function automatic int span_bytes(input int dws, input logic [3:0] first_be,
                                    input logic [3:0] last_be);
    int low;
    int high;
    low = 0;
    high = 3;
    if (dws == 1) begin
      if (first_be == 4'h0) return 1;
      while (!first_be[low]) low++;
      while (!first_be[high]) high--;
      return high - low + 1;
    end
    while (!first_be[low]) low++;
    while (!last_be[high]) high--;
    return dws * 4 - low - (3 - high);
  endfunction

  // sub-requests of a read above the max read request size, cut at its multiples
  function automatic void cut_read(input int start, input int dws, input logic [3:0] first_be,
                                   input logic [3:0] last_be, input int size, ref tb_sub_t subs[$]);
    int stop;
    int cursor;
    stop = start + dws * 4;
    subs.delete();
    cursor = start;
    while (cursor < stop) begin
      tb_sub_t sub;
      int next;
      next = (cursor / size + 1) * size;
      if (next > stop || dws * 4 <= size) next = stop;
      sub = '{default: 0};
      sub.addr = cursor;
      sub.dws = (next - cursor) / 4;
      sub.first_be = 4'hf;
      sub.last_be = 4'hf;
      subs.push_back(sub);
      cursor = next;
    end
    subs[0].first_be = first_be;
    subs[$].last_be = last_be;
    if (subs.size() == 1) begin
      subs[0].last_be = last_be;
    end else begin
      if (subs[0].dws == 1) subs[0].last_be = 4'h0;
      if (subs[$].dws == 1) begin
        subs[$].first_be = last_be;
        subs[$].last_be  = 4'h0;
      end
    end
    foreach (subs[i]) begin
      subs[i].sub_bytes = span_bytes(subs[i].dws, subs[i].first_be, subs[i].last_be);
      subs[i].reserve_cells = (i == 0) ? 0 : (subs[i].dws + 15) / 16;
    end
  endfunction

  function automatic void cut_completion(input kntb_desc_t desc, input int mps, input int rcb,
                                         ref tb_cpl_piece_t pieces[$]);
    int base;
    int stop;
    int cursor;
    pieces.delete();
    base = int'(desc.lower_addr) & ~3;
    stop = base + int'(desc.length) * 4;
    cursor = base;
    while (cursor < stop) begin
      tb_cpl_piece_t cut;
      int next;
      int first_byte;
      next = (stop - cursor > mps) ? ((cursor + mps) / rcb) * rcb : stop;
      first_byte = (cursor == base) ? int'(desc.lower_addr) : cursor;
      cut.dws = (next - cursor) / 4;
      cut.byte_count = int'(desc.byte_count) - (first_byte - int'(desc.lower_addr));
      cut.lower_addr = first_byte % 128;
      cut.first_dw = ((cursor - base) / 4) % 16;
      cut.first_cell = (cursor - base) / 64;
      cut.num_cells = (cut.first_dw + cut.dws + 15) / 16;
      pieces.push_back(cut);
      cursor = next;
    end
  endfunction

  // one head through the piece register, with random gaps between advances
  task automatic run_read();
    kntb_desc_t desc;
    tb_sub_t subs[$];
    int dws;
    int start;
    int size;

    max_read = 3'($urandom_range(0, 5));
    size = 128 << int'(max_read);
    dws = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 2) : $urandom_range(1, 1024);
    start = $urandom_range(0, (4096 - dws * 4) / 4) * 4;
    desc = '0;
    desc.tlp_type = TLP_MRD;
    desc.addr = {40'h12_3456_789a, 10'(start / 4)};
    desc.length = LEN_W'(dws);
    if (dws == 1) begin
      desc.first_be = ($urandom_range(0, 3) == 0) ? 4'h0 : 4'($urandom_range(1, 15));
      desc.last_be  = 4'h0;
    end else begin
      desc.first_be = 4'hf << $urandom_range(0, 3);
      desc.last_be  = 4'hf >> $urandom_range(0, 3);
    end
    cut_read(start, dws, desc.first_be, desc.last_be, size, subs);
    if (subs.size() > 1) split_reads++;

    @(posedge clk);
    head[CLS_NP] <= head_info(8'h5a, desc, max_payload, 1'b0);
    load[CLS_NP] <= 1'b1;
    @(posedge clk);
    load[CLS_NP] <= 1'b0;
    foreach (subs[i]) begin
      kntb_reseg_piece_t got;
      @(negedge clk);
      // a cut head is held for one cycle after it is loaded
      if (i == 0 && subs.size() > 1) begin
        if (!hold[CLS_NP]) fail("cut read not held after its load");
        @(negedge clk);
      end
      if (hold[CLS_NP]) fail("read held without a cut");
      got = piece[CLS_NP];
      if (int'(got.addr[PAGE_LOG2-1:2]) * 4 != subs[i].addr || int'(got.dws) != subs[i].dws ||
          got.first_be != subs[i].first_be || got.last_be != subs[i].last_be ||
          int'(got.sub_bytes) != subs[i].sub_bytes ||
          int'(got.reserve_cells) != subs[i].reserve_cells || got.chain_first != (i == 0) ||
          got.last != (i == subs.size() - 1) || got.addr[ADDR_W-1:PAGE_LOG2] != 52'h12_3456_789a ||
          data_need[CLS_NP] != '0 || cost[CLS_NP] != HEADER_ONLY_COST)
        fail($sformatf(
             "read at %h of %0d dws, size %0d, sub-request %0d: %h %0d %h/%h bytes %0d cells %0d, want %h %0d %h/%h bytes %0d cells %0d",
             start,
             dws,
             size,
             i,
             int'(got.addr[PAGE_LOG2-1:2]) * 4,
             got.dws,
             got.first_be,
             got.last_be,
             got.sub_bytes,
             got.reserve_cells,
             subs[i].addr,
             subs[i].dws,
             subs[i].first_be,
             subs[i].last_be,
             subs[i].sub_bytes,
             subs[i].reserve_cells
             ));
      if (read_span[CLS_NP].byte_count != BC_W'(span_bytes(dws, desc.first_be, desc.last_be)))
        fail("byte count of the original read lost");
      checked_subs++;
      while ($urandom_range(0, 2) == 0) @(posedge clk);
      advance[CLS_NP] <= (i != subs.size() - 1);
      grant[CLS_NP] <= 1'b1;
      @(posedge clk);
      advance[CLS_NP] <= 1'b0;
      grant[CLS_NP] <= 1'b0;
    end
  endtask

  task automatic run_completion(input logic [2:0] payload_code, input logic boundary_128,
                                input int dws, input int lower_addr);
    kntb_desc_t desc;
    tb_cpl_piece_t pieces[$];
    int mps;
    int rcb;

    max_payload = payload_code;
    rcb_128 = boundary_128;
    mps = 128 << int'(max_payload);
    rcb = rcb_128 ? 128 : 64;
    desc = '0;
    desc.tlp_type = TLP_CPLD;
    desc.length = LEN_W'(dws);
    desc.lower_addr = LA_W'(lower_addr);
    // the byte count covers later completions only when this one ends on the
    // boundary, so that no tail is kept
    desc.byte_count = BC_W'(dws * 4 - int'(desc.lower_addr[1:0]));
    if (((lower_addr & ~3) + dws * 4) % 128 == 0)
      desc.byte_count = desc.byte_count + BC_W'($urandom_range(0, 2) * 512);
    for (int c = 0; c < MAX_TLP_CELLS; c++) desc.cells[c] = CELL_W'($urandom);
    cut_completion(desc, mps, rcb, pieces);
    if (pieces.size() > 1) split_completions++;

    @(posedge clk);
    head[CLS_CPL] <= head_info(8'ha5, desc, max_payload, 1'b0);
    load[CLS_CPL] <= 1'b1;
    @(posedge clk);
    load[CLS_CPL] <= 1'b0;
    foreach (pieces[i]) begin
      kntb_reseg_piece_t got;
      logic cells_ok;
      @(negedge clk);
      if (i == 0 && pieces.size() > 1) begin
        if (!hold[CLS_CPL]) fail("cut completion not held after its load");
        @(negedge clk);
      end
      if (hold[CLS_CPL]) fail("completion held without a cut");
      got = piece[CLS_CPL];
      cells_ok = 1'b1;
      for (int c = 0; c < pieces[i].num_cells; c++)
      if (got.cells[c] != desc.cells[pieces[i].first_cell+c]) cells_ok = 1'b0;
      if (int'(got.dws) != pieces[i].dws || int'(got.byte_count) != pieces[i].byte_count ||
          int'(got.lower_addr) != pieces[i].lower_addr || int'(got.first_dw) != pieces[i].first_dw ||
          int'(got.num_cells) != pieces[i].num_cells || !cells_ok ||
          got.last != (i == pieces.size() - 1) ||
          int'(data_need[CLS_CPL]) != (pieces[i].dws + 3) / 4 ||
          int'(cost[CLS_CPL]) != pieces[i].dws * 4)
        fail($sformatf(
             "completion la %h of %0d dws, mps %0d rcb %0d, piece %0d: %0d dws bc %0d la %h dw %0d cells %0d, want %0d %0d %h %0d %0d",
             desc.lower_addr,
             dws,
             mps,
             rcb,
             i,
             got.dws,
             got.byte_count,
             got.lower_addr,
             got.first_dw,
             got.num_cells,
             pieces[i].dws,
             pieces[i].byte_count,
             pieces[i].lower_addr,
             pieces[i].first_dw,
             pieces[i].num_cells
             ));
      if (pieces[i].first_dw != 0) shifted_pieces++;
      checked_pieces++;
      while ($urandom_range(0, 2) == 0) @(posedge clk);
      advance[CLS_CPL] <= (i != pieces.size() - 1);
      grant[CLS_CPL] <= 1'b1;
      @(posedge clk);
      advance[CLS_CPL] <= 1'b0;
      grant[CLS_CPL] <= 1'b0;
    end
  endtask


  // completions of interleaved reads, cut by a completer on its own boundary
  typedef struct {
    int read;
    int serial;
    int idx;
    logic error;
    logic marked;
    int addr;
    int dws;
    int cells;
    kntb_desc_t desc;
  } tb_cpl_t;

  typedef struct {
    int requester_id;
    int tag;
    int entry;
    int queued;
    int mark_from;
    int start;
    int bytes;
    int answered;
    int sent_end;
    logic error;
    logic done;
  } tb_join_read_t;

  tb_join_read_t join_reads[$];
  tb_cpl_t join_cpls[int];
  int join_cell_serial[int];
  int join_cell_index[int];
  int join_desc_serial[int];
  int join_dw_sent[int];
  logic join_freed[int];
  int join_next_serial;
  int join_next_cell;
  int join_next_desc;
  int joined_pieces;
  int dropped_tails;
  int absorbed_heads;
  int flushed_tails;
  int join_cpl_count;
  int orphan_tails;
  int marked_heads;
  int held_most;
  int late_loads;
  int granted_marks;
  logic orphan_expected[int];
  int race_rounds;

  function automatic int align_down(input int position, input int size);
    return (position / size) * size;
  endfunction

  // completions the completer sends for one read, as a host would cut them
  function automatic void completer_cut(input int read, input int completer_mps,
                                        input int completer_rcb, input logic with_error,
                                        input int first_end, ref tb_cpl_t cpls[$]);
    int current;
    int stop;
    int dw_stop;
    int error_after;
    cpls.delete();
    current = join_reads[read].start;
    stop = current + join_reads[read].bytes;
    dw_stop = (stop + 3) & ~3;
    error_after = with_error ? $urandom_range(0, 4) : -1;
    while (current < stop) begin
      tb_cpl_t cpl;
      int piece_start;
      int piece_end;
      int first_boundary;
      int last_boundary;
      piece_start = current & ~3;
      cpl = '{default: 0};
      cpl.read = read;
      cpl.desc = '0;
      cpl.desc.requester_id = ID_W'(join_reads[read].requester_id);
      cpl.desc.tag = TAG_W'(join_reads[read].tag);
      cpl.desc.trk_entry = TRK_W'(join_reads[read].entry);
      cpl.marked = join_reads[read].mark_from >= 0 && cpls.size() >= join_reads[read].mark_from;
      cpl.desc.byte_count = BC_W'(stop - current);
      cpl.desc.lower_addr = LA_W'(current % 128);
      cpl.desc.poisoned = ($urandom_range(0, 15) == 0);
      if (error_after == 0) begin
        // an abort that is the first marked completion of its read leaves unchanged
        if (cpls.size() == join_reads[read].mark_from) cpl.marked = 1'b0;
        cpl.error = 1'b1;
        cpl.desc.tlp_type = TLP_CPL;
        cpl.desc.cpl_status = CPL_CA;
        cpl.desc.length = '0;
        cpl.desc.poisoned = 1'b0;
        cpls.push_back(cpl);
        return;
      end
      error_after--;
      first_boundary = align_down(current, completer_rcb) + completer_rcb;
      last_boundary = align_down(piece_start + completer_mps, completer_rcb);
      if (last_boundary >= stop) last_boundary = align_down(stop - 1, completer_rcb);
      if (cpls.size() == 0 && first_end > current && first_end < stop) begin
        piece_end = first_end;
      end else if (first_boundary > last_boundary ||
          (dw_stop - piece_start <= completer_mps && $urandom_range(0, 1) == 0)) begin
        piece_end = dw_stop;
      end else begin
        piece_end = first_boundary +
            completer_rcb * $urandom_range(0, (last_boundary - first_boundary) / completer_rcb);
      end
      cpl.desc.tlp_type = TLP_CPLD;
      cpl.desc.cpl_status = CPL_SC;
      cpl.addr = piece_start;
      cpl.dws = (piece_end - piece_start) / 4;
      cpl.desc.length = LEN_W'(cpl.dws);
      cpls.push_back(cpl);
      current = piece_end;
    end
  endfunction

  // The head behind the current one, as the prefetch shows it: the head that
  // loads in this cycle, or else the next one to load. The next completion is
  // queued as soon as it waits there.
  task automatic show_second(ref tb_cpl_t queue[$], ref tb_cpl_t next_cpl, ref logic next_ready,
                             input logic loading, input tb_cpl_t loaded);
    if (loading) begin
      second_valid[CLS_CPL] <= 1'b1;
      second[CLS_CPL] <= head_info(DESC_W'(loaded.idx), loaded.desc, max_payload, 1'b0);
    end
    if (!next_ready && queue.size() != 0) begin
      next_cpl = queue.pop_front();
      enqueue_cpl(next_cpl);
      next_ready = 1'b1;
    end
    if (!loading) begin
      second_valid[CLS_CPL] <= next_ready;
      second[CLS_CPL] <= next_ready ?
          head_info(DESC_W'(next_cpl.idx), next_cpl.desc, max_payload, 1'b0) : '0;
    end
  endtask

  // serial, cells and descriptor index of a completion as it is queued
  function automatic void enqueue_cpl(ref tb_cpl_t cpl);
    cpl.serial = join_next_serial++;
    cpl.cells = (cpl.dws + 15) / 16;
    join_freed[cpl.serial] = 1'b0;
    for (int c = 0; c < cpl.cells; c++) begin
      // cells of descriptors not yet freed stay taken
      for (int tries = 0; tries < NUM_CELLS; tries++) begin
        if (!join_cell_serial.exists(join_next_cell) ||
            join_freed[join_cell_serial[join_next_cell]])
          break;
        join_next_cell = (join_next_cell + 1) % NUM_CELLS;
      end
      cpl.desc.cells[c] = CELL_W'(join_next_cell);
      join_cell_serial[join_next_cell] = cpl.serial;
      join_cell_index[join_next_cell] = c;
      join_next_cell = (join_next_cell + 1) % NUM_CELLS;
    end
    // descriptors not yet freed stay taken
    for (int tries = 0; tries < NUM_DESCS; tries++) begin
      if (!join_desc_serial.exists(join_next_desc) || join_freed[join_desc_serial[join_next_desc]])
        break;
      join_next_desc = (join_next_desc + 1) % NUM_DESCS;
    end
    cpl.idx = join_next_desc;
    join_next_desc = (join_next_desc + 1) % NUM_DESCS;
    join_desc_serial[cpl.idx] = cpl.serial;
    join_dw_sent[cpl.serial] = 0;
    join_freed[cpl.serial] = 1'b0;
    join_cpls[cpl.serial] = cpl;
  endfunction

  task automatic free_desc(input int serial, input string why);
    if (!join_cpls.exists(serial))
      fail($sformatf("%s frees an unknown descriptor %0d", why, serial));
    if (join_freed[serial]) fail($sformatf("%s frees descriptor %0d twice", why, serial));
    if (join_dw_sent[serial] != join_cpls[serial].dws)
      fail($sformatf("%s frees descriptor %0d after %0d of its %0d dws", why, serial,
                     join_dw_sent[serial], join_cpls[serial].dws));
    join_freed[serial] = 1'b1;
  endtask

  // one dw of a piece, found through its cell
  task automatic check_dw(input int read, input kntb_cell_ptr_t cell_ptr, input int dw,
                          ref int address);
    int serial;
    int index;
    if (!join_cell_serial.exists(int'(cell_ptr)))
      fail($sformatf("cell %0d of no completion", cell_ptr));
    serial = join_cell_serial[int'(cell_ptr)];
    index = join_cell_index[int'(cell_ptr)] * 16 + dw;
    if (join_cpls[serial].read != read)
      fail($sformatf("piece of read %0d carries a dw of read %0d", read, join_cpls[serial].read));
    if (index >= join_cpls[serial].dws || join_cpls[serial].addr + index * 4 != address)
      fail($sformatf("read %0d: dw at %h expected, completion %0d dw %0d found (at %h)", read,
                     address, serial, index, join_cpls[serial].addr + index * 4));
    if (join_freed[serial]) fail($sformatf("dw of freed descriptor %0d sent", serial));
    join_dw_sent[serial]++;
    address += 4;
  endtask

  task automatic check_join_piece(input kntb_reseg_piece_t got, input int serial,
                                  input int mps, input int rcb);
    tb_cpl_t head;
    int read;
    int remaining;
    int next_byte;
    int address;
    int own;
    int bytes;
    int cells_needed;
    head = join_cpls[serial];
    read = head.read;
    remaining = join_reads[read].bytes - join_reads[read].answered;
    next_byte = join_reads[read].start + join_reads[read].answered;
    if (int'(got.byte_count) != remaining || int'(got.lower_addr) != next_byte % 128)
      fail($sformatf("read %0d piece of completion %0d: bc %0d la %h, want %0d %h", read, serial,
                     got.byte_count, got.lower_addr, remaining, next_byte % 128));

    // error completion, which covers a held tail and frees it unsent
    if (head.error) begin
      if (!got.last || got.join_cells != '0 || got.num_cells != '0 || got.desc_keep ||
          data_need[CLS_CPL] != '0 || cost[CLS_CPL] != HEADER_ONLY_COST)
        fail($sformatf("error completion %0d of read %0d not sent alone", serial, read));
      if (got.join_free) begin
        int tail;
        if (!join_desc_serial.exists(int'(got.join_desc_idx))) fail("error frees an unknown index");
        tail = join_desc_serial[int'(got.join_desc_idx)];
        if (join_cpls[tail].read != read || join_freed[tail] ||
            join_dw_sent[tail] == join_cpls[tail].dws)
          fail($sformatf("error completion of read %0d frees descriptor %0d wrongly", read, tail));
        join_freed[tail] = 1'b1;
        dropped_tails++;
      end
      free_desc(serial, "error completion");
      join_reads[read].done = 1'b1;
      join_reads[read].error = 1'b1;
      return;
    end

    // payload, tail first
    address = next_byte & ~3;
    own = int'(got.dws);
    if (got.join_free) begin
      if (got.join_cells == '0 || int'(got.join_dws) == 0)
        fail($sformatf("join without a tail: %p", got));
      for (int k = 0; k < int'(got.join_dws); k++)
      check_dw(read, got.cells[(int'(got.first_dw) + k) / 16], (int'(got.first_dw) + k) % 16,
               address);
      own = int'(got.dws) - int'(got.join_dws);
      for (int k = 0; k < own; k++)
      check_dw(read, got.cells[int'(got.join_cells) + k / 16], k % 16, address);
      cells_needed = int'(got.join_cells) + (own + 15) / 16;
      joined_pieces++;
    end else begin
      for (int k = 0; k < own; k++)
      check_dw(read, got.cells[(int'(got.first_dw) + k) / 16], (int'(got.first_dw) + k) % 16,
               address);
      cells_needed = (int'(got.first_dw) + own + 15) / 16;
    end
    if (int'(got.num_cells) != cells_needed || cells_needed > MAX_TLP_CELLS)
      fail($sformatf("piece of %0d cells, %0d needed", got.num_cells, cells_needed));
    if (int'(got.dws) * 4 > mps || got.dws == '0)
      fail($sformatf("piece of %0d dws, max payload %0d", got.dws, mps));
    if (int'(data_need[CLS_CPL]) != (int'(got.dws) + 3) / 4 ||
        int'(cost[CLS_CPL]) != int'(got.dws) * 4)
      fail("credit need or cost of a completion piece");
    bytes = int'(got.dws) * 4 - (next_byte % 4);
    if (bytes > remaining) bytes = remaining;
    join_reads[read].answered += bytes;

    // the last piece before a kept tail names the cells before the one the tail starts in
    begin
      int want_lead;
      want_lead = 0;
      if (got.desc_keep && got.last)
        want_lead = ((join_reads[read].start + join_reads[read].answered) / 4 - head.addr / 4) / 16;
      if (int'(got.lead_cells) != want_lead)
        fail($sformatf("read %0d piece of completion %0d frees %0d leading cells, want %0d", read,
                       serial, got.lead_cells, want_lead));
      if (want_lead != 0) partial_pieces++;
    end
    if (join_reads[read].answered < join_reads[read].bytes && (address % rcb) != 0)
      fail($sformatf("read %0d: a piece that is not the last ends at %h, off the %0d-byte boundary",
                     read, address, rcb));

    // frees
    if (got.join_free) begin
      if (!join_desc_serial.exists(int'(got.join_desc_idx))) fail("join frees an unknown index");
      free_desc(join_desc_serial[int'(got.join_desc_idx)], "joined piece");
    end
    if (got.last && !got.desc_keep) free_desc(serial, "last piece");
    if (join_reads[read].answered == join_reads[read].bytes) join_reads[read].done = 1'b1;
    checked_pieces++;
  endtask

  // a tail freed on the free port, orphaned by a mark or left at a flush
  task automatic take_tail_free(input logic flushing);
    int serial;
    if (!join_desc_serial.exists(int'(tail_free_idx[CLS_CPL])))
      fail("tail free of an unknown index");
    serial = join_desc_serial[int'(tail_free_idx[CLS_CPL])];
    if (join_freed[serial]) fail($sformatf("tail free of descriptor %0d twice", serial));
    if (join_dw_sent[serial] == join_cpls[serial].dws)
      fail("tail free of a descriptor with no tail");
    if (orphan_expected.exists(serial)) begin
      orphan_expected.delete(serial);
      orphan_tails++;
    end else if (flushing) begin
      flushed_tails++;
    end else begin
      fail($sformatf("tail of descriptor %0d freed outside a flush and without a mark", serial));
    end
    join_freed[serial] = 1'b1;
    tail_taken[CLS_CPL] <= 1'b1;
  endtask

  // reads with a tail held, from the completions that have left the piece register
  function automatic int held_tails();
    int count;
    count = 0;
    foreach (join_reads[r])
    if (!join_reads[r].done && join_reads[r].queued > join_reads[r].answered) count++;
    return count;
  endfunction

  // A marked head is taken by the egress once it is offered: the piece
  // register only sees it leave without a grant. Its read is answered by the
  // abort, and a tail it joined must come back on the free port.
  task automatic take_marked(input kntb_reseg_piece_t got, input int serial, input logic granted);
    tb_cpl_t head;
    int read;
    int remaining;
    int next_byte;
    head = join_cpls[serial];
    read = head.read;
    if (!join_reads[read].done) begin
      remaining = join_reads[read].bytes - join_reads[read].answered;
      next_byte = join_reads[read].start + join_reads[read].answered;
      if (int'(got.byte_count) != remaining || int'(got.lower_addr) != next_byte % 128)
        fail($sformatf("marked completion %0d of read %0d: bc %0d la %h, want %0d %h", serial, read,
                       got.byte_count, got.lower_addr, remaining, next_byte % 128));
    end
    if (got.join_free) begin
      int tail;
      if (!join_desc_serial.exists(int'(got.join_desc_idx))) fail("marked join of an unknown index");
      tail = join_desc_serial[int'(got.join_desc_idx)];
      if (join_cpls[tail].read != read) fail("marked completion joins the tail of another read");
      if (granted) begin
        // the abort frees the tail through the data side
        if (join_freed[tail]) fail($sformatf("abort frees descriptor %0d twice", tail));
        join_freed[tail] = 1'b1;
        granted_marks++;
      end else begin
        orphan_expected[tail] = 1'b1;
      end
    end
    join_freed[serial] = 1'b1;
    join_reads[read].done = 1'b1;
    marked_heads++;
  endtask

  // One round: reads of one source, their completions interleaved. A crowd
  // round sends more reads of one requester than the old store had slots, all
  // with tails, and a mark round marks the completions of some reads.
  task automatic run_join_round(input logic with_flush, input logic crowd, input logic with_marks);
    tb_cpl_t queue[$];
    tb_cpl_t next_cpl;
    tb_cpl_t loaded;
    logic next_ready;
    logic loading;
    int head_age;
    tb_cpl_t per_read[$][$];
    int entries[$];
    int mps;
    int rcb;
    int completer_rcb;
    int completer_mps;
    int reads;
    int head_serial;
    logic head_active;
    int mark_delay;
    logic late_drop;
    logic no_load;
    int cycles;
    int stop_after;

    round_name = $sformatf("%s%s%sround: ", with_flush ? "flush " : "", crowd ? "crowd " : "",
                           with_marks ? "mark " : "");
    max_payload = 3'($urandom_range(0, 2));
    rcb_128 = crowd || ($urandom_range(0, 3) != 0);
    mps = 128 << int'(max_payload);
    rcb = rcb_128 ? 128 : 64;
    completer_rcb = (crowd || $urandom_range(0, 3) != 0) ? 64 : 128;
    completer_mps = 128 << $urandom_range(0, 2);
    reads = crowd ? $urandom_range(OLD_TAIL_SLOTS + 4, 48) : $urandom_range(1, OLD_TAIL_SLOTS);

    // every read has its own tracker entry
    for (int e = 0; e < TRK_ENTRIES; e++) entries.push_back(e);
    entries.shuffle();

    // reads and their completions, interleaved in read order
    join_reads.delete();
    per_read = {};
    for (int r = 0; r < reads; r++) begin
      tb_join_read_t read;
      tb_cpl_t cpls[$];
      // requester id and tag pairs are unique among the reads of a round
      read = '{default: 0};
      read.requester_id = crowd ? 7 : r % 4;
      read.tag = r * 131 % 1024;
      read.entry = entries[r];
      read.mark_from = (with_marks && $urandom_range(0, 2) == 0) ? $urandom_range(0, 3) : -1;
      read.start = $urandom_range(0, 4095);
      read.bytes = $urandom_range(1, (4096 - read.start) < 2048 ? 4096 - read.start : 2048);
      if (crowd) begin
        // the first completion of a crowd read ends on a 64-byte boundary that is not on 128
        read.start = $urandom_range(0, 1) * 2048 + 128 * $urandom_range(0, 7) +
            4 * $urandom_range(0, 15);
        read.bytes = $urandom_range(600, 4096 - read.start < 1900 ? 4096 - read.start : 1900);
      end
      join_reads.push_back(read);
      completer_cut(r, completer_mps, completer_rcb, !crowd && $urandom_range(0, 9) == 0,
                    crowd ? (read.start / 128) * 128 + 64 + 128 * $urandom_range(0, 3) : 0, cpls);
      per_read.push_back(cpls);
    end
    queue.delete();
    if (crowd) begin
      // the first completion of every read first, then the rest interleaved
      for (int r = 0; r < reads; r++) queue.push_back(per_read[r].pop_front());
    end
    forever begin
      int open[$];
      int pick;
      for (int r = 0; r < reads; r++) if (per_read[r].size() != 0) open.push_back(r);
      if (open.size() == 0) break;
      pick = open[$urandom_range(0, open.size() - 1)];
      queue.push_back(per_read[pick].pop_front());
    end

    // a flush round stops sending after a random point, and leaves tails held
    stop_after = with_flush ? $urandom_range(0, queue.size()) : queue.size();
    while (queue.size() > stop_after) void'(queue.pop_back());

    head_active = 1'b0;
    head_serial = -1;
    mark_delay = 0;
    late_drop = 1'b0;
    cycles = 0;
    next_ready = 1'b0;
    head_age = 0;
    // a fence of the source arms the marks for the whole round
    armed[CLS_CPL] <= with_marks;
    while (head_active || late_drop || queue.size() != 0 || next_ready) begin
      @(negedge clk);
      load[CLS_CPL] <= 1'b0;
      grant[CLS_CPL] <= 1'b0;
      advance[CLS_CPL] <= 1'b0;
      drop[CLS_CPL] <= 1'b0;
      tail_taken[CLS_CPL] <= 1'b0;
      if (++cycles > 100000) fail("join round does not finish");
      head_age++;
      if (tail_free_valid[CLS_CPL] && $urandom_range(0, 1) == 0) take_tail_free(1'b0);
      no_load = 1'b0;
      if (late_drop) begin
        drop[CLS_CPL] <= 1'b1;
        late_drop = 1'b0;
      end

      // the mark is set a cycle before the piece register needs it, so that the
      // pop seen at the next negedge is already settled
      if (mark_delay != 0 && --mark_delay == 0) marked[CLS_CPL] <= join_cpls[head_serial].marked;

      if (head_active) begin
        if (pop[CLS_CPL]) begin
          int read;
          if (hold[CLS_CPL] == 1'b0) fail("head popped while offered");
          if (marked[CLS_CPL]) fail("marked head taken into the tail store");
          if (head_age == 1) early_pops++;
          read = join_cpls[head_serial].read;
          join_reads[read].queued = join_cpls[head_serial].addr + join_cpls[head_serial].dws * 4 -
              join_reads[read].start;
          absorbed_heads++;
          head_active = 1'b0;
        end else if (!hold[CLS_CPL] && mark_delay == 0 && join_cpls[head_serial].marked) begin
          // An abort of a joined head may be granted to the piece register,
          // unless the joined piece would leave a new tail. The rest of the
          // head is then dropped in a later cycle.
          kntb_reseg_piece_t got;
          logic granted;
          got = piece[CLS_CPL];
          granted = got.join_free && !(got.desc_keep && got.last) && $urandom_range(0, 1) == 0;
          take_marked(got, head_serial, granted);
          if (granted) begin
            grant[CLS_CPL] <= 1'b1;
            if (!got.last) begin
              late_drop = 1'b1;
              no_load = 1'b1;
            end
          end else begin
            drop[CLS_CPL] <= 1'b1;
          end
          head_active = 1'b0;
        end else if (!hold[CLS_CPL] && $urandom_range(0, 2) != 0) begin
          kntb_reseg_piece_t got;
          int read;
          got = piece[CLS_CPL];
          read = join_cpls[head_serial].read;
          check_join_piece(got, head_serial, mps, rcb);
          if (got.join_free && head_age == 1) quick_joins++;
          grant[CLS_CPL] <= 1'b1;
          advance[CLS_CPL] <= !got.last;
          if (got.last) begin
            head_active = 1'b0;
            if (!join_cpls[head_serial].error)
              join_reads[read].queued = join_cpls[head_serial].addr +
                  join_cpls[head_serial].dws * 4 - join_reads[read].start;
          end
        end
      end
      if (held_tails() > held_most) held_most = held_tails();
      loading = 1'b0;
      if (!head_active && !no_load && next_ready && $urandom_range(0, 3) != 0) begin
        tb_cpl_t cpl;
        cpl = next_cpl;
        next_ready = 1'b0;
        loaded = cpl;
        loading = 1'b1;
        head_age = 0;
        head_serial = cpl.serial;
        head[CLS_CPL] <= head_info(DESC_W'(cpl.idx), cpl.desc, max_payload, 1'b0);
        load[CLS_CPL] <= 1'b1;
        marked[CLS_CPL] <= 1'b0;
        mark_delay = 1;
        head_active = 1'b1;
        join_cpl_count++;
      end
      show_second(queue, next_cpl, next_ready, loading, loaded);
    end
    second_valid[CLS_CPL] <= 1'b0;
    armed[CLS_CPL] <= 1'b1;
    @(negedge clk);
    load[CLS_CPL] <= 1'b0;
    grant[CLS_CPL] <= 1'b0;
    advance[CLS_CPL] <= 1'b0;
    drop[CLS_CPL] <= 1'b0;
    marked[CLS_CPL] <= 1'b0;
    tail_taken[CLS_CPL] <= 1'b0;
    repeat (2) @(negedge clk);

    // A flush frees every held tail once, one per cycle. It comes with a
    // head that is dropped while it is held and a head that loads in that
    // cycle, as a purge pops them.
    if (with_flush) begin
      tb_cpl_t spare;
      flush[CLS_CPL] <= 1'b1;
      if (join_reads.size() != 0) begin
        spare = '{default: 0};
        spare.read = 0;
        spare.dws = 20;
        spare.addr = 0;
        spare.desc.tlp_type = TLP_CPLD;
        spare.desc.length = LEN_W'(20);
        spare.desc.byte_count = BC_W'(4000);
        spare.desc.lower_addr = LA_W'(4);
        spare.desc.trk_entry = TRK_W'(join_reads[0].entry);
        for (int n = 0; n < 2; n++) begin
          enqueue_cpl(spare);
          head[CLS_CPL] <= head_info(DESC_W'(spare.idx), spare.desc, max_payload,
                                     1'b0);
          load[CLS_CPL] <= 1'b1;
          @(negedge clk);
          if (!hold[CLS_CPL])
            fail($sformatf("head not held after its load (tail held %0d, entry %0d)",
                           tail_held[CLS_CPL], spare.desc.trk_entry));
          join_freed[spare.serial] = 1'b1;
          late_loads++;
        end
        load[CLS_CPL] <= 1'b0;
      end
      cycles = 0;
      while (tail_held[CLS_CPL]) begin
        @(negedge clk);
        tail_taken[CLS_CPL] <= 1'b0;
        if (++cycles > 2000) fail("flush does not finish");
        if (tail_free_valid[CLS_CPL] && $urandom_range(0, 1) == 0) take_tail_free(1'b1);
      end
      @(negedge clk);
      tail_taken[CLS_CPL] <= 1'b0;
      flush[CLS_CPL] <= 1'b0;
      @(negedge clk);
    end

    // orphans of marked heads leave on the free port
    cycles = 0;
    while (tail_held[CLS_CPL]) begin
      @(negedge clk);
      tail_taken[CLS_CPL] <= 1'b0;
      if (++cycles > 2000) fail("tail held after every read finished");
      if (tail_free_valid[CLS_CPL] && $urandom_range(0, 1) == 0) take_tail_free(1'b0);
    end
    @(negedge clk);
    tail_taken[CLS_CPL] <= 1'b0;

    // every read answered, every descriptor freed once, nothing held
    if (orphan_expected.size() != 0) fail("tail of a marked head never freed");
    foreach (join_freed[serial])
    if (!join_freed[serial]) fail($sformatf("descriptor %0d never freed", serial));
    if (!with_flush)
      foreach (join_reads[r])
      if (!join_reads[r].done)
        fail($sformatf("read %0d answered %0d of %0d bytes", r, join_reads[r].answered,
                       join_reads[r].bytes));
    join_cpls.delete();
    join_cell_serial.delete();
    join_cell_index.delete();
    join_desc_serial.delete();
    join_dw_sent.delete();
    join_freed.delete();
  endtask

  // A purge flush of the source that starts a cycle or two after a joined
  // piece or an error completion was granted with its tail. The tail has
  // then left through the data side and must not come back on the free port.
  task automatic run_join_then_flush(input logic with_error, input int flush_delay);
    tb_cpl_t cpls[$];
    tb_join_read_t read;
    int cycles;

    round_name = $sformatf("%s grant then flush after %0d: ", with_error ? "error" : "join",
                           flush_delay);
    max_payload = 3'd0;
    rcb_128 = 1'b1;
    read = '{default: 0};
    read.requester_id = 3;
    read.tag = 17;
    read.entry = $urandom_range(0, TRK_ENTRIES - 1);
    read.mark_from = -1;
    read.start = 128 * $urandom_range(0, 15);
    read.bytes = 128;
    join_reads.delete();
    join_reads.push_back(read);

    // a 64-byte head kept whole as a tail, then the head that joins it
    for (int n = 0; n < 2; n++) begin
      tb_cpl_t cpl;
      cpl = '{default: 0};
      cpl.read = 0;
      cpl.desc = '0;
      cpl.desc.requester_id = ID_W'(read.requester_id);
      cpl.desc.tag = TAG_W'(read.tag);
      cpl.desc.trk_entry = TRK_W'(read.entry);
      cpl.desc.byte_count = BC_W'(read.bytes - 64 * n);
      cpl.desc.lower_addr = LA_W'((read.start + 64 * n) % 128);
      cpl.addr = read.start + 64 * n;
      if (n == 1 && with_error) begin
        cpl.error = 1'b1;
        cpl.desc.tlp_type = TLP_CPL;
        cpl.desc.cpl_status = CPL_CA;
      end else begin
        cpl.dws = 16;
        cpl.desc.tlp_type = TLP_CPLD;
        cpl.desc.cpl_status = CPL_SC;
        cpl.desc.length = LEN_W'(16);
      end
      cpls.push_back(cpl);
    end

    for (int n = 0; n < 2; n++) begin
      tb_cpl_t cpl;
      cpl = cpls[n];
      enqueue_cpl(cpl);
      @(negedge clk);
      head[CLS_CPL] <= head_info(DESC_W'(cpl.idx), cpl.desc, max_payload, 1'b0);
      load[CLS_CPL] <= 1'b1;
      cycles = 0;
      forever begin
        @(negedge clk);
        load[CLS_CPL] <= 1'b0;
        grant[CLS_CPL] <= 1'b0;
        if (++cycles > 20) fail("head neither kept nor offered");
        if (n == 0 && pop[CLS_CPL]) begin
          join_reads[0].queued = 64;
          absorbed_heads++;
          break;
        end
        if (n == 1 && !hold[CLS_CPL]) begin
          if (!piece[CLS_CPL].join_free) fail("second head does not join the tail");
          check_join_piece(piece[CLS_CPL], cpl.serial, 128, 128);
          grant[CLS_CPL] <= 1'b1;
          break;
        end
      end
    end

    // the flush takes every tail it offers at once
    @(negedge clk);
    grant[CLS_CPL] <= 1'b0;
    repeat (flush_delay - 1) @(negedge clk);
    flush[CLS_CPL] <= 1'b1;
    for (int n = 0; n < 8; n++) begin
      @(negedge clk);
      tail_taken[CLS_CPL] <= 1'b0;
      if (tail_free_valid[CLS_CPL]) take_tail_free(1'b1);
    end
    @(negedge clk);
    tail_taken[CLS_CPL] <= 1'b0;
    flush[CLS_CPL] <= 1'b0;
    if (tail_held[CLS_CPL]) fail("tail still held after the flush");
    if (!join_reads[0].done) fail("read not answered");
    foreach (join_freed[serial])
    if (!join_freed[serial]) fail($sformatf("descriptor %0d never freed", serial));
    join_cpls.delete();
    join_cell_serial.delete();
    join_cell_index.delete();
    join_desc_serial.delete();
    join_dw_sent.delete();
    join_freed.delete();
    race_rounds++;
  endtask

  // Reads answered in 64-byte completions, one read after the other, with
  // every head granted as soon as it is offered and the next head loaded in
  // the cycle the last one leaves. Returns the cycles from the first load to
  // the last grant.
  task automatic run_rate(input logic boundary_128, input int reads, output int cycles);
    tb_cpl_t queue[$];
    tb_cpl_t next_cpl;
    tb_cpl_t loaded;
    logic next_ready;
    logic loading;
    int head_age;
    int head_serial;
    logic head_active;
    int done_cpls;
    int total;

    round_name = $sformatf("rate with rcb %0d: ", boundary_128 ? 128 : 64);
    max_payload = 3'd0;
    rcb_128 = boundary_128;
    join_reads.delete();
    queue.delete();
    for (int r = 0; r < reads; r++) begin
      tb_join_read_t read;
      read = '{default: 0};
      read.requester_id = 5;
      read.tag = r;
      read.entry = r;
      read.mark_from = -1;
      read.start = 512 * (r % 8);
      read.bytes = 512;
      join_reads.push_back(read);
      for (int n = 0; n < 8; n++) begin
        tb_cpl_t cpl;
        cpl = '{default: 0};
        cpl.read = r;
        cpl.desc = '0;
        cpl.desc.requester_id = ID_W'(read.requester_id);
        cpl.desc.tag = TAG_W'(read.tag);
        cpl.desc.trk_entry = TRK_W'(read.entry);
        cpl.desc.byte_count = BC_W'(read.bytes - 64 * n);
        cpl.desc.lower_addr = LA_W'((read.start + 64 * n) % 128);
        cpl.desc.tlp_type = TLP_CPLD;
        cpl.desc.cpl_status = CPL_SC;
        cpl.desc.length = LEN_W'(16);
        cpl.addr = read.start + 64 * n;
        cpl.dws = 16;
        queue.push_back(cpl);
      end
    end
    total = queue.size();

    head_active = 1'b0;
    head_serial = -1;
    done_cpls = 0;
    cycles = 0;
    next_ready = 1'b0;
    head_age = 0;
    armed[CLS_CPL] <= 1'b0;
    while (done_cpls < total) begin
      @(negedge clk);
      load[CLS_CPL] <= 1'b0;
      grant[CLS_CPL] <= 1'b0;
      advance[CLS_CPL] <= 1'b0;
      if (head_active) cycles++;
      head_age++;
      if (cycles > 10 * total) fail("completions do not leave");
      if (head_active) begin
        if (pop[CLS_CPL]) begin
          if (head_age == 1) early_pops++;
          join_reads[join_cpls[head_serial].read].queued += 64;
          head_active = 1'b0;
          done_cpls++;
        end else if (!hold[CLS_CPL]) begin
          kntb_reseg_piece_t got;
          got = piece[CLS_CPL];
          check_join_piece(got, head_serial, 128, boundary_128 ? 128 : 64);
          if (got.join_free && head_age == 1) quick_joins++;
          grant[CLS_CPL] <= 1'b1;
          advance[CLS_CPL] <= !got.last;
          if (got.last) begin
            head_active = 1'b0;
            done_cpls++;
          end
        end
      end
      loading = 1'b0;
      if (!head_active && next_ready) begin
        loaded = next_cpl;
        next_ready = 1'b0;
        head_serial = loaded.serial;
        head[CLS_CPL] <= head_info(DESC_W'(loaded.idx), loaded.desc, max_payload, 1'b0);
        load[CLS_CPL] <= 1'b1;
        head_active = 1'b1;
        head_age = 0;
        loading = 1'b1;
      end
      show_second(queue, next_cpl, next_ready, loading, loaded);
    end
    @(negedge clk);
    grant[CLS_CPL] <= 1'b0;
    advance[CLS_CPL] <= 1'b0;
    second_valid[CLS_CPL] <= 1'b0;
    armed[CLS_CPL] <= 1'b1;
    repeat (3) @(negedge clk);
    if (tail_held[CLS_CPL]) fail("tail held after every read finished");
    foreach (join_reads[r])
    if (!join_reads[r].done) fail($sformatf("read %0d not answered", r));
    foreach (join_freed[serial])
    if (!join_freed[serial]) fail($sformatf("descriptor %0d never freed", serial));
    join_cpls.delete();
    join_cell_serial.delete();
    join_cell_index.delete();
    join_desc_serial.delete();
    join_dw_sent.delete();
    join_freed.delete();
  endtask

  initial begin
    round_name = "";
    checked_subs = 0;
    checked_pieces = 0;
    shifted_pieces = 0;
    split_reads = 0;
    split_completions = 0;
    rst_n = 1'b0;
    max_payload = '0;
    max_read = '0;
    rcb_128 = 1'b0;
    load = '0;
    advance = '0;
    grant = '0;
    flush = '0;
    tail_taken = '0;
    head = '0;
    join_next_serial = 0;
    join_next_cell = 0;
    join_next_desc = 0;
    joined_pieces = 0;
    dropped_tails = 0;
    absorbed_heads = 0;
    flushed_tails = 0;
    join_cpl_count = 0;
    orphan_tails = 0;
    marked_heads = 0;
    held_most = 0;
    late_loads = 0;
    granted_marks = 0;
    race_rounds = 0;
    marked = '0;
    drop = '0;
    armed = '1;
    second_valid = '0;
    second = '0;
    early_pops = 0;
    quick_joins = 0;
    busy_percent = 0;
    busy_held_cycles = 0;
    partial_pieces = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // random reads, and every completion start, length, payload size and
    // boundary
    fork
      for (int n = 0; n < HEADS; n++) run_read();
      for (int code = 0; code < 3; code++)
      for (int boundary = 0; boundary < 2; boundary++)
      for (int dws = 1; dws <= MAX_PAYLOAD_BYTES / 4; dws++)
      for (int lower_addr = 0; lower_addr < 128; lower_addr++)
      run_completion(3'(code), 1'(boundary), dws, lower_addr);
    join
    $display("sub-requests %0d of %0d split reads, completion pieces %0d of %0d split completions",
             checked_subs, split_reads, checked_pieces, split_completions);
    $display("pieces starting inside a cell %0d", shifted_pieces);
    if (split_reads < HEADS / 4 || split_completions == 0 || shifted_pieces == 0)
      fail("too few cut heads");

    // flushes right behind a grant that took a tail along
    for (int delay = 1; delay <= 2; delay++)
    for (int error = 0; error < 2; error++)
    for (int n = 0; n < 4; n++) run_join_then_flush(1'(error), delay);
    round_name = "";
    $display("flushes behind a join grant %0d", race_rounds);

    // Completion rate with and without tails. A 64-byte completion that is a
    // tail as a whole is popped in its first cycle as the head, and the next
    // completion of its read loads with the joined piece and is offered in
    // the cycle after, so both boundaries move one completion per cycle.
    begin
      int plain_cycles;
      int tail_cycles;
      run_rate(1'b0, RATE_READS, plain_cycles);
      run_rate(1'b1, RATE_READS, tail_cycles);
      round_name = "";
      $display("64-byte completions %0d: %0d cycles with rcb 64, %0d cycles with rcb 128",
               RATE_READS * 8, plain_cycles, tail_cycles);
      if (plain_cycles > RATE_READS * 8 * 2 || tail_cycles > RATE_READS * 8)
        fail("completion rate below the stated figure");
    end

    // joins of interleaved reads, some rounds ending in a flush, and every third round with partial
    // frees owed at random
    for (int round = 0; round < JOIN_ROUNDS; round++) begin
      busy_percent = (round % 3 == 0) ? 30 : 0;
      run_join_round($urandom_range(0, 4) == 0, round % 5 == 1, round % 5 == 2);
    end
    busy_percent = 0;
    $display("join rounds %0d: completions %0d, joined pieces %0d, tails dropped at an error %0d",
             JOIN_ROUNDS, join_cpl_count, joined_pieces, dropped_tails);
    $display("heads kept whole as a tail %0d, tails flushed %0d", absorbed_heads, flushed_tails);
    $display("most tails held at once %0d, marked heads %0d, tails freed behind a mark %0d",
             held_most, marked_heads, orphan_tails);
    $display("heads loaded while a dropped head was held %0d, aborts granted with their tail %0d",
             late_loads, granted_marks);
    $display("heads taken whole in their first cycle %0d, joined pieces offered in it %0d",
             early_pops, quick_joins);
    if (joined_pieces < JOIN_ROUNDS || dropped_tails == 0 || absorbed_heads == 0 ||
        flushed_tails == 0)
      fail("too few joins");
    if (held_most <= OLD_TAIL_SLOTS || marked_heads == 0 || orphan_tails == 0 || late_loads == 0 ||
        granted_marks == 0)
      fail("too few held tails, marks or late loads");
    if (early_pops == 0 || quick_joins == 0) fail("too few heads taken ahead");
    $display("pieces ahead of a kept tail with leading cells %0d, cycles a tail free waited on a partial free %0d",
             partial_pieces, busy_held_cycles);
    if (partial_pieces == 0 || busy_held_cycles == 0) fail("too few partial frees");
    $display("TEST PASSED");
    $finish;
  end

endmodule

`timescale 1ns / 1ps

module kntb_reseg_tb;

  import kntb_pkg::*;
  import kntb_sched_pkg::*;

  localparam int unsigned HEADS = 4000;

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
      .reseg_piece          (piece[cls]),
      .reseg_data_need      (data_need[cls]),
      .reseg_cost           (cost[cls]),
      .reseg_read_span      (read_span[cls]),
      .reseg_hold           (hold[cls])
    );
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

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

  task automatic fail(input string message);
    $error("%s", message);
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
      if (i != subs.size() - 1) begin
        advance[CLS_NP] <= 1'b1;
        @(posedge clk);
        advance[CLS_NP] <= 1'b0;
      end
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
    desc.byte_count = BC_W'(dws * 4 - int'(desc.lower_addr[1:0]) + $urandom_range(0, 2) * 512);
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
      if (i != pieces.size() - 1) begin
        advance[CLS_CPL] <= 1'b1;
        @(posedge clk);
        advance[CLS_CPL] <= 1'b0;
      end
    end
  endtask

  initial begin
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
    head = '0;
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
    $display("TEST PASSED");
    $finish;
  end

endmodule

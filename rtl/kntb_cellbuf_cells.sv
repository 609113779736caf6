module kntb_cellbuf_cells
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned WQ_DEPTH = 8,
    localparam int unsigned RD_COUNT_W = $clog2(CBUF_RD_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // cell writes, on the pointers allocated for this cycle
    input logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
    input kntb_beat_t [NUM_SLOTS-1:0] ing_cbuf_cell_wr_data,
    input kntb_cell_ptr_t [NUM_SLOTS-1:0] cell_wr_ptr,

    // write queue state for the enqueue wait
    output logic [WQ_DEPTH-1:0] wq_valid_next,
    output logic [WQ_DEPTH-1:0] wq_pop,
    output logic [$clog2(WQ_DEPTH):0] wq_count,
    output logic write_plan_error,

    // client link: cell reads
    input logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
    input kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
    input logic [NUM_PORTS-1:0] egr_cbuf_rd_keep,
    output logic [NUM_PORTS-1:0] cbuf_egr_rd_credit,
    output logic [NUM_PORTS-1:0] cbuf_egr_rd_valid,
    output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag,
    output kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data,
    output logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable,

    // view for the bound checker
    output logic [NUM_PORTS-1:0][RD_COUNT_W-1:0] read_held,
    output logic [NUM_PORTS-1:0] read_grant,
    output kntb_cell_ptr_t [NUM_PORTS-1:0] read_grant_ptr,
    output logic [NUM_PORTS-1:0] read_grant_keep,

    // cells freed by granted reads without keep
    output logic [NUM_BANKS-1:0] read_free_valid,
    output logic [NUM_BANKS-1:0][ROW_W-1:0] read_free_row,

    // per-cell ecc results of this cycle's returns
    output logic [NUM_PORTS-1:0] ecc_corrected,
    output logic [NUM_PORTS-1:0] ecc_uncorrectable,

    // error injection into the next cell written
    input kntb_ecc_inject_t ecc_inject,
    output logic ecc_inject_done
);

  localparam int unsigned WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam int unsigned WQ_CNT_W = WQ_IDX_W + 1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_WORD_W-1:0] bank_word_t;

  // write stage
  logic [NUM_SLOTS-1:0] wr_valid_w1;
  kntb_cell_ptr_t [NUM_SLOTS-1:0] wr_ptr_w1;
  kntb_beat_t [NUM_SLOTS-1:0] wr_data_w1;
  bank_word_t [NUM_SLOTS-1:0] wr_word_w1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_w1 <= '0;
    end else begin
      wr_valid_w1 <= ing_cbuf_cell_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (ing_cbuf_cell_wr_valid[slot]) begin
        wr_ptr_w1[slot]  <= cell_wr_ptr[slot];
        wr_data_w1[slot] <= ing_cbuf_cell_wr_data[slot];
      end
    end
  end

  // error injection
  // The armed fields stay in their flops after the hit, and the register file sends no new injection before
  // the done pulse has reached it, so the encode stage can still read them in the cycle after the hit.
  logic inject_armed_q;
  logic inject_two_q;
  logic [ECC_BIT_W-1:0] inject_bit_a_q;
  logic [ECC_BIT_W-1:0] inject_bit_b_q;
  logic inject_hit;
  logic inject_hit_w1;
  logic inject_done_q;
  bank_word_t inject_mask;

  assign inject_hit = inject_armed_q && ing_cbuf_cell_wr_valid[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed_q <= 1'b0;
      inject_two_q <= 1'b0;
      inject_bit_a_q <= '0;
      inject_bit_b_q <= '0;
      inject_hit_w1 <= 1'b0;
      inject_done_q <= 1'b0;
    end else begin
      inject_hit_w1 <= inject_hit;
      inject_done_q <= inject_hit;
      if (ecc_inject.valid) begin
        inject_armed_q <= 1'b1;
        inject_two_q <= ecc_inject.two;
        inject_bit_a_q <= ecc_inject.bit_a;
        inject_bit_b_q <= ecc_inject.bit_b;
      end else if (inject_hit) begin
        inject_armed_q <= 1'b0;
      end
    end
  end

  always_comb begin
    inject_mask = '0;
    if (inject_hit_w1) begin
      for (int index = 0; index < BANK_WORD_W; index++) begin
        inject_mask[index] = (ECC_BIT_W'(index) == inject_bit_a_q)
            ^ (inject_two_q && ECC_BIT_W'(index) == inject_bit_b_q);
      end
    end
  end

  assign ecc_inject_done = inject_done_q;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : gen_encode
    bank_word_t encoded;

    for (genvar word = 0; word < ECC_WORDS; word++) begin : gen_word
      kntb_secded_enc #(
          .DATA_W(64)
      ) u_enc (
          .data    (wr_data_w1[slot][64*word+:64]),
          .codeword(encoded[ECC_WORD_W*word+:ECC_WORD_W])
      );
    end

    if (slot == 0) begin : gen_inject
      assign wr_word_w1[slot] = encoded ^ inject_mask;
    end else begin : gen_plain
      assign wr_word_w1[slot] = encoded;
    end
  end

  // write queue, absorbing two writes to one bank in a cycle. The words are
  // split by index parity to keep each flop array under the synthesis limit;
  // the two pushes of a cycle have consecutive indexes, so each half takes at
  // most one. The head entry is copied into flops so the bank write does not
  // wait for the queue read.
  localparam int unsigned WQ_HALF = WQ_DEPTH / 2;
  localparam int unsigned WQ_ROW_W = WQ_IDX_W - 1;

  kntb_cell_ptr_t wq_ptr_q[WQ_DEPTH];
  bank_word_t wq_word_even_q[WQ_HALF];
  bank_word_t wq_word_odd_q[WQ_HALF];
  logic [WQ_DEPTH-1:0] wq_valid_q;
  logic [WQ_IDX_W-1:0] wq_head_q;
  logic [WQ_IDX_W-1:0] wq_tail_q;
  logic [WQ_CNT_W-1:0] wq_count_q;
  kntb_cell_ptr_t wq_head_ptr_q;
  bank_word_t wq_head_word_q;

  // the bank writes of a cycle are planned in the cycle before from the state
  // that cycle leaves, so the bank controls and the read grants start at flops
  logic head_write_q;
  logic [NUM_SLOTS-1:0] direct_write_q;
  logic [NUM_BANKS-1:0] bank_write_q;
  logic [NUM_BANKS-1:0] bank_from_head_q;
  logic [NUM_BANKS-1:0][NUM_SLOTS-1:0] bank_from_slot_q;

  logic head_write;
  bank_t head_bank;
  logic [NUM_SLOTS-1:0] queue_push;

  assign head_write = head_write_q;
  assign head_bank  = wq_head_ptr_q[CELL_W-1-:BANK_W];
  assign queue_push = wr_valid_w1 & ~direct_write_q;

  logic [WQ_IDX_W-1:0] push_index_0;
  logic [WQ_IDX_W-1:0] push_index_1;
  logic [1:0] push_count;

  assign push_index_0 = wq_tail_q;
  assign push_index_1 = wq_tail_q + WQ_IDX_W'(queue_push[0]);
  assign push_count   = 2'(queue_push[0]) + 2'(queue_push[1]);

  always_comb begin
    wq_pop = '0;
    wq_pop[wq_head_q] = head_write;
    wq_valid_next = wq_valid_q & ~wq_pop;
    if (queue_push[0]) begin
      wq_valid_next[push_index_0] = 1'b1;
    end
    if (queue_push[1]) begin
      wq_valid_next[push_index_1] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_valid_q <= '0;
      wq_head_q  <= '0;
      wq_tail_q  <= '0;
      wq_count_q <= '0;
    end else begin
      wq_valid_q <= wq_valid_next;
      wq_head_q  <= wq_head_q + WQ_IDX_W'(head_write);
      wq_tail_q  <= wq_tail_q + WQ_IDX_W'(push_count);
      wq_count_q <= wq_count_q + WQ_CNT_W'(push_count) - WQ_CNT_W'(head_write);
    end
  end

  // push into the half that owns each index
  logic [NUM_SLOTS-1:0][WQ_IDX_W-1:0] push_index;
  logic even_push;
  logic odd_push;
  logic [WQ_ROW_W-1:0] even_row;
  logic [WQ_ROW_W-1:0] odd_row;
  bank_word_t even_word;
  bank_word_t odd_word;

  assign push_index = {push_index_1, push_index_0};

  always_comb begin
    even_push = 1'b0;
    odd_push  = 1'b0;
    even_row  = '0;
    odd_row   = '0;
    even_word = wr_word_w1[0];
    odd_word  = wr_word_w1[0];
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (queue_push[slot] && !push_index[slot][0]) begin
        even_push = 1'b1;
        even_row  = push_index[slot][WQ_IDX_W-1:1];
        even_word = wr_word_w1[slot];
      end
      if (queue_push[slot] && push_index[slot][0]) begin
        odd_push = 1'b1;
        odd_row  = push_index[slot][WQ_IDX_W-1:1];
        odd_word = wr_word_w1[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push[0]) begin
      wq_ptr_q[push_index_0] <= wr_ptr_w1[0];
    end
    if (queue_push[1]) begin
      wq_ptr_q[push_index_1] <= wr_ptr_w1[1];
    end
    if (even_push) begin
      wq_word_even_q[even_row] <= even_word;
    end
    if (odd_push) begin
      wq_word_odd_q[odd_row] <= odd_word;
    end
  end

  // head copy, loaded with the entry that is head in the next cycle
  logic [WQ_IDX_W-1:0] head_index_next;
  logic head_load;
  kntb_cell_ptr_t head_ptr_next;
  bank_word_t head_word_next;

  assign head_index_next = wq_head_q + WQ_IDX_W'(head_write);
  assign head_load = head_write || queue_push != '0;

  always_comb begin
    if (queue_push[0] && push_index_0 == head_index_next) begin
      head_ptr_next  = wr_ptr_w1[0];
      head_word_next = wr_word_w1[0];
    end else if (queue_push[1] && push_index_1 == head_index_next) begin
      head_ptr_next  = wr_ptr_w1[1];
      head_word_next = wr_word_w1[1];
    end else begin
      head_ptr_next = wq_ptr_q[head_index_next];
      head_word_next = head_index_next[0] ? wq_word_odd_q[head_index_next[WQ_IDX_W-1:1]]
          : wq_word_even_q[head_index_next[WQ_IDX_W-1:1]];
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      wq_head_ptr_q  <= head_ptr_next;
      wq_head_word_q <= head_word_next;
    end
  end

  assign wq_count = wq_count_q;
  assign write_plan_error = head_write_q && wq_count_q == '0;

  // plan of the next cycle: the queue head first, then each new write to a
  // bank that nothing before it writes. While the queue holds fewer than
  // YIELD_LIMIT entries, a write gives its bank to a read head of the next
  // cycle and waits in the queue, and the queue head does so at most once in
  // a row. A read would otherwise lose its bank to a write in every cycle in
  // which the allocation follows the reads, as it does in steady traffic.
  localparam int unsigned YIELD_LIMIT = 2;

  logic [WQ_CNT_W-1:0] wq_count_next;
  logic queue_next;
  logic head_yield_next;
  logic head_yielded_q;
  logic head_write_next;
  bank_t head_bank_next;
  bank_t [NUM_SLOTS-1:0] slot_bank_next;
  logic [NUM_BANKS-1:0] read_wanted_next;
  logic [NUM_SLOTS-1:0] planned_write;
  logic [NUM_SLOTS-1:0] yielded_write;
  logic [NUM_SLOTS-1:0] direct_write_next;
  logic [NUM_PORTS-1:0] read_request;
  bank_t [NUM_PORTS-1:0] read_bank;
  logic [NUM_PORTS-1:0] follow_read_valid;
  bank_t [NUM_PORTS-1:0] follow_read_bank;

  always_comb begin
    wq_count_next = wq_count_q + WQ_CNT_W'(push_count) - WQ_CNT_W'(head_write);
    queue_next = wq_count_next != '0;
    head_bank_next = head_load ? head_ptr_next[CELL_W-1-:BANK_W] : head_bank;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_bank_next[slot] = cell_wr_ptr[slot][CELL_W-1-:BANK_W];
    end
    // the head of the next cycle is taken to be the request behind this head,
    // or this head when nothing is behind it, so the plan does not wait for
    // the read grants; a head that is not granted is missed for one cycle
    read_wanted_next = '0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (follow_read_valid[client]) begin
        read_wanted_next[follow_read_bank[client]] = 1'b1;
      end else if (read_request[client]) begin
        read_wanted_next[read_bank[client]] = 1'b1;
      end
    end
    head_yield_next = queue_next && read_wanted_next[head_bank_next] && !head_yielded_q
        && wq_count_next < WQ_CNT_W'(YIELD_LIMIT);
    head_write_next = queue_next && !head_yield_next;
    planned_write[0] = ing_cbuf_cell_wr_valid[0]
        && !(head_write_next && head_bank_next == slot_bank_next[0]);
    planned_write[1] = ing_cbuf_cell_wr_valid[1]
        && !(head_write_next && head_bank_next == slot_bank_next[1])
        && !(planned_write[0] && slot_bank_next[0] == slot_bank_next[1]);
    yielded_write[0] = planned_write[0] && read_wanted_next[slot_bank_next[0]]
        && wq_count_next < WQ_CNT_W'(YIELD_LIMIT);
    yielded_write[1] = planned_write[1] && read_wanted_next[slot_bank_next[1]]
        && wq_count_next + WQ_CNT_W'(yielded_write[0]) < WQ_CNT_W'(YIELD_LIMIT);
    direct_write_next = planned_write & ~yielded_write;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_write_q <= 1'b0;
      head_yielded_q <= 1'b0;
      direct_write_q <= '0;
      bank_write_q <= '0;
      bank_from_head_q <= '0;
      bank_from_slot_q <= '0;
    end else begin
      head_write_q   <= head_write_next;
      head_yielded_q <= head_yield_next;
      direct_write_q <= direct_write_next;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic from_head;
        logic from_slot_0;
        logic from_slot_1;
        from_head   = head_write_next && head_bank_next == bank_t'(bank);
        from_slot_0 = direct_write_next[0] && slot_bank_next[0] == bank_t'(bank);
        from_slot_1 = direct_write_next[1] && slot_bank_next[1] == bank_t'(bank);
        bank_write_q[bank] <= from_head || from_slot_0 || from_slot_1;
        bank_from_head_q[bank] <= from_head;
        bank_from_slot_q[bank] <= {from_slot_1, from_slot_0};
      end
    end
  end

  // bank writes
  logic [NUM_BANKS-1:0] bank_write;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_write_row;
  bank_word_t [NUM_BANKS-1:0] bank_write_word;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_write[bank] = bank_write_q[bank];
      bank_write_row[bank] = (wq_head_ptr_q[ROW_W-1:0] & {ROW_W{bank_from_head_q[bank]}})
          | (wr_ptr_w1[0][ROW_W-1:0] & {ROW_W{bank_from_slot_q[bank][0]}})
          | (wr_ptr_w1[1][ROW_W-1:0] & {ROW_W{bank_from_slot_q[bank][1]}});
      bank_write_word[bank] = (wq_head_word_q & {BANK_WORD_W{bank_from_head_q[bank]}})
          | (wr_word_w1[0] & {BANK_WORD_W{bank_from_slot_q[bank][0]}})
          | (wr_word_w1[1] & {BANK_WORD_W{bank_from_slot_q[bank][1]}});
    end
  end

  // read requests, one queue per client; the own-port client reads no cells
  logic [PORT_W-1:0] read_first_q;
  kntb_cell_ptr_t [NUM_PORTS-1:0] read_ptr;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] read_tag;
  logic [NUM_PORTS-1:0] read_keep;

  for (genvar client = 0; client < NUM_PORTS; client++) begin : gen_read_queue
    if (client == PORT) begin : gen_own
      assign read_request[client] = 1'b0;
      assign follow_read_valid[client] = 1'b0;
      assign follow_read_bank[client] = '0;
      assign read_ptr[client] = '0;
      assign read_tag[client] = '0;
      assign read_keep[client] = 1'b0;
      assign cbuf_egr_rd_credit[client] = 1'b0;
      assign read_held[client] = '0;

      logic unused_own_read;
      assign unused_own_read = ^{
        egr_cbuf_rd_valid[client],
        egr_cbuf_rd_ptr[client],
        egr_cbuf_rd_tag[client],
        egr_cbuf_rd_keep[client],
        read_tag[client],
        read_keep[client]
      };
    end else begin : gen_peer
      kntb_cell_ptr_t follow_ptr;
      logic [CELL_RD_TAG_W-1:0] follow_tag;
      logic follow_keep;

      logic [CELL_W+CELL_RD_TAG_W:0] request_word;

      assign request_word = {
        egr_cbuf_rd_ptr[client], egr_cbuf_rd_tag[client], egr_cbuf_rd_keep[client]
      };

      kntb_cellbuf_request_queue #(
          .WIDTH        (CELL_W + CELL_RD_TAG_W + 1),
          .DEPTH        (CBUF_RD_SLOTS),
          .HEAD_REGISTER(1'b1)
      ) u_read_queue (
          .clk          (clk),
          .rst_n        (rst_n),
          .request_valid(egr_cbuf_rd_valid[client]),
          .request_data (request_word),
          .head_valid   (read_request[client]),
          .head_data    ({read_ptr[client], read_tag[client], read_keep[client]}),
          .head_take    (read_grant[client]),
          .follow_valid (follow_read_valid[client]),
          .follow_data  ({follow_ptr, follow_tag, follow_keep}),
          .slot_credit  (cbuf_egr_rd_credit[client]),
          .held_count   (read_held[client])
      );

      assign follow_read_bank[client] = follow_ptr[CELL_W-1-:BANK_W];

      logic unused_follow_read;
      assign unused_follow_read = ^{follow_ptr[ROW_W-1:0], follow_tag, follow_keep};
    end
    assign read_bank[client] = read_ptr[client][CELL_W-1-:BANK_W];
  end

  // the winner of each bank is found without the bank writes, so the read
  // address does not wait for the write decision
  logic [NUM_PORTS-1:0] read_win;

  always_comb begin
    for (int client = 0; client < NUM_PORTS; client++) begin
      logic blocked;
      blocked = 1'b0;
      for (int ahead = 1; ahead < NUM_PORTS; ahead++) begin
        logic [PORT_W-1:0] other;
        logic [PORT_W-1:0] rank;
        other = PORT_W'(client + NUM_PORTS - ahead);
        rank  = PORT_W'(client) - read_first_q;
        if (PORT_W'(ahead) <= rank && read_request[other] && read_bank[other] == read_bank[client])
        begin
          blocked = 1'b1;
        end
      end
      read_win[client]   = read_request[client] && !blocked;
      read_grant[client] = read_win[client] && !bank_write[read_bank[client]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_first_q <= '0;
    end else begin
      read_first_q <= read_first_q + PORT_W'(1);
    end
  end

  logic [NUM_BANKS-1:0] bank_read_win;
  logic [NUM_BANKS-1:0] bank_read;
  logic [NUM_BANKS-1:0] bank_read_keep;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_read_row;

  always_comb begin
    bank_read_win  = '0;
    bank_read_keep = '0;
    bank_read_row  = '0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (read_win[client]) begin
        bank_read_win[read_bank[client]]  = 1'b1;
        bank_read_keep[read_bank[client]] = read_keep[client];
        bank_read_row[read_bank[client]]  = read_ptr[client][ROW_W-1:0];
      end
    end
    bank_read = bank_read_win & ~bank_write;
  end

  // a read with keep leaves its cell allocated for a later read
  assign read_free_valid = bank_read & ~bank_read_keep;
  assign read_grant_keep = read_keep;
  assign read_free_row   = bank_read_row;
  assign read_grant_ptr  = read_ptr;

  // banks
  bank_word_t [NUM_BANKS-1:0] bank_rdata;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    kntb_ram_sp #(
        .DEPTH(BANK_CELLS),
        .WIDTH(BANK_WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write[bank] || bank_read_win[bank]),
        .we   (bank_write[bank]),
        .addr (bank_write[bank] ? bank_write_row[bank] : bank_read_row[bank]),
        .wdata(bank_write_word[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // bank decode in the cycle after the bank read
  kntb_beat_t [NUM_BANKS-1:0] bank_data_r1;
  logic [NUM_BANKS-1:0][ECC_WORDS-1:0] word_corrected_r1;
  logic [NUM_BANKS-1:0][ECC_WORDS-1:0] word_uncorrectable_r1;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_decode
    for (genvar word = 0; word < ECC_WORDS; word++) begin : gen_word
      kntb_secded_dec #(
          .DATA_W(64)
      ) u_dec (
          .codeword     (bank_rdata[bank][ECC_WORD_W*word+:ECC_WORD_W]),
          .data         (bank_data_r1[bank][64*word+:64]),
          .corrected    (word_corrected_r1[bank][word]),
          .uncorrectable(word_uncorrectable_r1[bank][word])
      );
    end
  end

  // cell returns, two cycles after the grant and so in request order
  for (genvar client = 0; client < NUM_PORTS; client++) begin : gen_return
    if (client == PORT) begin : gen_own
      assign cbuf_egr_rd_valid[client] = 1'b0;
      assign cbuf_egr_rd_tag[client] = '0;
      assign cbuf_egr_rd_data[client] = '0;
      assign cbuf_egr_rd_uncorrectable[client] = 1'b0;
      assign ecc_corrected[client] = 1'b0;
      assign ecc_uncorrectable[client] = 1'b0;
    end else begin : gen_peer
      logic valid_r1;
      logic [CELL_RD_TAG_W-1:0] tag_r1;
      bank_t bank_r1;
      logic valid_r2;
      logic [CELL_RD_TAG_W-1:0] tag_r2;
      kntb_beat_t data_r2;
      logic corrected_r2;
      logic uncorrectable_r2;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_r1 <= 1'b0;
          valid_r2 <= 1'b0;
          corrected_r2 <= 1'b0;
          uncorrectable_r2 <= 1'b0;
        end else begin
          valid_r1 <= read_grant[client];
          valid_r2 <= valid_r1;
          corrected_r2 <= valid_r1 && |word_corrected_r1[bank_r1];
          uncorrectable_r2 <= valid_r1 && |word_uncorrectable_r1[bank_r1];
        end
      end

      always_ff @(posedge clk) begin
        if (read_grant[client]) begin
          tag_r1  <= read_tag[client];
          bank_r1 <= read_bank[client];
        end
        if (valid_r1) begin
          tag_r2  <= tag_r1;
          data_r2 <= bank_data_r1[bank_r1];
        end
      end

      assign cbuf_egr_rd_valid[client] = valid_r2;
      assign cbuf_egr_rd_tag[client] = tag_r2;
      assign cbuf_egr_rd_data[client] = data_r2;
      assign cbuf_egr_rd_uncorrectable[client] = uncorrectable_r2;
      assign ecc_corrected[client] = corrected_r2 && !uncorrectable_r2;
      assign ecc_uncorrectable[client] = uncorrectable_r2;
    end
  end

endmodule

module kntb_cellbuf_alloc
  import kntb_pkg::*;
#(
    // smaller only in the formal harness
    parameter int unsigned ROWS = BANK_CELLS
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // pre-allocated pointers
    output kntb_cell_ptr_t [NUM_SLOTS-1:0] alloc_ptr,
    output logic [NUM_SLOTS-1:0] alloc_valid,
    input logic [NUM_SLOTS-1:0] alloc_use,

    // frees, at most one read free per bank and one drop free
    input logic [NUM_BANKS-1:0] read_free_valid,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] read_free_row,
    input logic drop_free_valid,
    input kntb_cell_ptr_t drop_free_ptr,

    // free cells per bank, pre-allocated pointers included
    output logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count
);

  localparam int unsigned POINTER_W = $clog2(ROWS);
  localparam int unsigned BANK_CNT_W = POINTER_W + 1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [POINTER_W-1:0] pointer_t;

  row_t free_row_q[NUM_BANKS][ROWS];
  pointer_t head_q[NUM_BANKS];
  pointer_t tail_q[NUM_BANKS];
  logic [BANK_CNT_W-1:0] count_q[NUM_BANKS];
  pointer_t init_row_q;
  logic init_done_q;

  kntb_cell_ptr_t [NUM_SLOTS-1:0] ptr_q;
  logic [NUM_SLOTS-1:0] ptr_valid_q;

  logic [NUM_BANKS-1:0] bank_nonempty_q;
  logic [NUM_BANKS-1:0] bank_multiple_q;
  row_t [NUM_BANKS-1:0] bank_head_row;
  row_t [NUM_BANKS-1:0] bank_second_row;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_head_row[bank]   = free_row_q[bank][head_q[bank]];
      bank_second_row[bank] = free_row_q[bank][head_q[bank]+POINTER_W'(1)];
    end
  end

  // pairwise bank order: more free cells first, the lower bank on a tie. The
  // compares are made on the counts of the next cycle and registered, so the
  // refill only combines flops.
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] bank_more_q;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] bank_before;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        bank_before[bank][other] = bank_more_q[bank][other]
            || (bank < other && !bank_more_q[other][bank]);
      end
    end
  end

  // the refill is computed for every way the ingress can use the two slots, so
  // the write valids of this cycle only select among registered choices
  localparam int unsigned NUM_USES = 1 << NUM_SLOTS;

  kntb_cell_ptr_t [NUM_USES-1:0][NUM_SLOTS-1:0] use_ptr_d;
  logic [NUM_USES-1:0][NUM_SLOTS-1:0] use_ptr_valid_d;
  logic [NUM_USES-1:0][NUM_BANKS-1:0][1:0] use_pop_count;

  for (genvar use_case = 0; use_case < NUM_USES; use_case++) begin : gen_use
    // kept pointer after this use
    logic [NUM_SLOTS-1:0] slot_kept;
    logic keep_valid;
    kntb_cell_ptr_t keep_ptr;
    bank_t keep_bank;

    assign slot_kept  = ptr_valid_q & ~NUM_SLOTS'(use_case);
    assign keep_valid = slot_kept[0] ^ slot_kept[1];
    assign keep_ptr   = slot_kept[0] ? ptr_q[0] : ptr_q[1];
    assign keep_bank  = keep_ptr[CELL_W-1-:BANK_W];

    // the most-free bank goes first, so single writes draw down the bank that
    // has the most cells; banks are ranked from the shared pairwise compares
    logic [NUM_BANKS-1:0] eligible;
    logic [NUM_BANKS-1:0] rank_first;
    logic [NUM_BANKS-1:0] rank_second;
    bank_t first_bank;
    bank_t second_bank;
    logic first_found;
    logic second_found;

    always_comb begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        eligible[bank] = bank_nonempty_q[bank] && !(keep_valid && keep_bank == bank_t'(bank));
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic [2:0] ahead;
        ahead = '0;
        for (int other = 0; other < NUM_BANKS; other++) begin
          if (other != bank) begin
            ahead = ahead + 3'(eligible[other] && bank_before[other][bank]);
          end
        end
        rank_first[bank]  = eligible[bank] && ahead == 3'd0;
        rank_second[bank] = eligible[bank] && ahead == 3'd1;
      end
      first_bank   = '0;
      second_bank  = '0;
      first_found  = rank_first != '0;
      second_found = rank_second != '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (rank_first[bank]) begin
          first_bank = bank_t'(bank);
        end
        if (rank_second[bank]) begin
          second_bank = bank_t'(bank);
        end
      end
    end

    // refill
    logic [NUM_SLOTS-1:0] new_valid;
    bank_t [NUM_SLOTS-1:0] new_bank;
    logic [NUM_SLOTS-1:0] new_second_row;
    kntb_cell_ptr_t [NUM_SLOTS-1:0] new_ptr;
    logic need_two;
    logic keep_first;

    assign need_two = !slot_kept[0] && !slot_kept[1];

    always_comb begin
      new_valid = '0;
      new_bank = '0;
      new_second_row = '0;
      if (init_done_q && !(slot_kept[0] && slot_kept[1])) begin
        new_valid[0] = first_found;
        new_bank[0]  = first_bank;
        if (keep_valid && !first_found) begin
          new_valid[0] = bank_nonempty_q[keep_bank];
          new_bank[0]  = keep_bank;
        end
        if (need_two) begin
          if (second_found) begin
            new_valid[1] = 1'b1;
            new_bank[1]  = second_bank;
          end else if (first_found && bank_multiple_q[first_bank]) begin
            new_valid[1] = 1'b1;
            new_bank[1] = first_bank;
            new_second_row[1] = 1'b1;
          end
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        use_pop_count[use_case][bank] = 2'(new_valid[0] && new_bank[0] == bank_t'(bank))
            + 2'(new_valid[1] && new_bank[1] == bank_t'(bank));
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        new_ptr[slot] = {
          new_bank[slot],
          new_second_row[slot] ? bank_second_row[new_bank[slot]] : bank_head_row[new_bank[slot]]
        };
      end
    end

    // slot order: the pointer in the fuller bank goes to slot 0
    assign keep_first = !new_valid[0] || !bank_more_q[new_bank[0]][keep_bank];

    always_comb begin
      if (slot_kept[0] && slot_kept[1]) begin
        use_ptr_d[use_case] = ptr_q;
        use_ptr_valid_d[use_case] = ptr_valid_q;
      end else if (keep_valid) begin
        if (keep_first) begin
          use_ptr_d[use_case] = {new_ptr[0], keep_ptr};
          use_ptr_valid_d[use_case] = {new_valid[0], 1'b1};
        end else begin
          use_ptr_d[use_case] = {keep_ptr, new_ptr[0]};
          use_ptr_valid_d[use_case] = 2'b11;
        end
      end else begin
        use_ptr_d[use_case] = new_ptr;
        use_ptr_valid_d[use_case] = new_valid;
      end
    end
  end

  kntb_cell_ptr_t [NUM_SLOTS-1:0] ptr_d;
  logic [NUM_SLOTS-1:0] ptr_valid_d;
  logic [NUM_BANKS-1:0][1:0] pop_count;

  // The use of this cycle picks a precomputed refill with and-or on its
  // decode, so that synthesis does not share one refill behind the select.
  always_comb begin
    ptr_d = '0;
    ptr_valid_d = '0;
    pop_count = '0;
    for (int use_case = 0; use_case < NUM_USES; use_case++) begin
      if (alloc_use == NUM_SLOTS'(use_case)) begin
        ptr_d = ptr_d | use_ptr_d[use_case];
        ptr_valid_d = ptr_valid_d | use_ptr_valid_d[use_case];
        pop_count = pop_count | use_pop_count[use_case];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_valid_q <= '0;
    end else begin
      ptr_valid_q <= ptr_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (ptr_valid_d[slot]) begin
        ptr_q[slot] <= ptr_d[slot];
      end
    end
  end

  // free lists; read frees come from the read arbiter late in the cycle and
  // are pushed one cycle later
  logic [NUM_BANKS-1:0] read_free_valid_q;
  row_t [NUM_BANKS-1:0] read_free_row_q;
  logic [NUM_BANKS-1:0] drop_hit;
  logic [NUM_BANKS-1:0][1:0] push_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_free_valid_q <= '0;
    end else begin
      read_free_valid_q <= read_free_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (read_free_valid[bank]) begin
        read_free_row_q[bank] <= read_free_row[bank];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      drop_hit[bank]   = drop_free_valid && drop_free_ptr[CELL_W-1-:BANK_W] == bank_t'(bank);
      push_count[bank] = 2'(read_free_valid_q[bank]) + 2'(drop_hit[bank]);
    end
  end

  logic [NUM_BANKS-1:0][BANK_CNT_W-1:0] count_next;
  logic [NUM_BANKS-1:0] nonempty_next;
  logic [NUM_BANKS-1:0] multiple_next;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] more_next;

  // The flags during the free list fill are compared on a count of their own,
  // so that no timing path runs from the pops through the add to a compare.
  logic [NUM_BANKS-1:0][BANK_CNT_W-1:0] init_count_next;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      init_count_next[bank] = (init_row_q == POINTER_W'(ROWS - 1)) ? BANK_CNT_W'(ROWS)
          : count_q[bank];
      if (!init_done_q) begin
        count_next[bank] = init_count_next[bank];
      end else begin
        count_next[bank] = count_q[bank] + BANK_CNT_W'(push_count[bank])
            - BANK_CNT_W'(pop_count[bank]);
      end
    end
  end

  // The flags of the next counts are not compared after the add. A cycle
  // moves a count by -2 to +2, so every flag is compared on the registered
  // counts for each change, and the pops of this cycle only select.
  localparam int unsigned MAX_STEP = 2;
  localparam int unsigned STEPS = 2 * MAX_STEP + 1;
  localparam int unsigned SPREAD = 2 * STEPS - 1;

  typedef logic signed [BANK_CNT_W+1:0] bank_diff_t;

  logic [NUM_BANKS-1:0][STEPS-1:0] nonempty_by_step;
  logic [NUM_BANKS-1:0][STEPS-1:0] multiple_by_step;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][SPREAD-1:0] more_by_spread;
  logic [NUM_BANKS-1:0][STEPS-1:0] step_hit;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int step = 0; step < STEPS; step++) begin
        nonempty_by_step[bank][step] = bank_diff_t'({2'b00, count_q[bank]}) +
            bank_diff_t'(step - MAX_STEP) > bank_diff_t'(0);
        multiple_by_step[bank][step] = bank_diff_t'({2'b00, count_q[bank]}) +
            bank_diff_t'(step - MAX_STEP) > bank_diff_t'(1);
        step_hit[bank][step] = 32'(push_count[bank]) - 32'(pop_count[bank]) == step - MAX_STEP;
      end
      for (int other = 0; other < NUM_BANKS; other++) begin
        for (int spread = 0; spread < SPREAD; spread++) begin
          more_by_spread[bank][other][spread] = bank_diff_t'({2'b00, count_q[bank]}) -
              bank_diff_t'({2'b00, count_q[other]}) > bank_diff_t'(spread - 2 * MAX_STEP);
        end
      end
    end

    // the spread of two changes is decoded one-hot and picks with and-or, so
    // that the select is no chain of priority muxes
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      nonempty_next[bank] = |(nonempty_by_step[bank] & step_hit[bank]);
      multiple_next[bank] = |(multiple_by_step[bank] & step_hit[bank]);
      for (int other = 0; other < NUM_BANKS; other++) begin
        logic [SPREAD-1:0] spread_hit;
        spread_hit = '0;
        for (int step = 0; step < STEPS; step++) begin
          for (int other_step = 0; other_step < STEPS; other_step++) begin
            spread_hit[other_step-step+2*MAX_STEP] = spread_hit[other_step-step+2*MAX_STEP] ||
                (step_hit[bank][step] && step_hit[other][other_step]);
          end
        end
        more_next[bank][other] = |(spread_hit & more_by_spread[bank][other]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q <= '0;
      init_done_q <= 1'b0;
      bank_nonempty_q <= '0;
      bank_multiple_q <= '0;
      bank_more_q <= '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        head_q[bank]  <= '0;
        tail_q[bank]  <= '0;
        count_q[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        count_q[bank] <= count_next[bank];
        if (init_done_q) begin
          bank_nonempty_q[bank] <= nonempty_next[bank];
          bank_multiple_q[bank] <= multiple_next[bank];
          bank_more_q[bank] <= more_next[bank];
        end else begin
          bank_nonempty_q[bank] <= init_count_next[bank] != '0;
          bank_multiple_q[bank] <= init_count_next[bank] > BANK_CNT_W'(1);
          for (int other = 0; other < NUM_BANKS; other++) begin
            bank_more_q[bank][other] <= init_count_next[bank] > init_count_next[other];
          end
        end
      end
      if (!init_done_q) begin
        init_row_q <= init_row_q + POINTER_W'(1);
        if (init_row_q == POINTER_W'(ROWS - 1)) begin
          init_done_q <= 1'b1;
        end
      end else begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          head_q[bank] <= head_q[bank] + POINTER_W'(pop_count[bank]);
          tail_q[bank] <= tail_q[bank] + POINTER_W'(push_count[bank]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!init_done_q) begin
        free_row_q[bank][init_row_q] <= row_t'(init_row_q);
      end else begin
        if (read_free_valid_q[bank]) begin
          free_row_q[bank][tail_q[bank]] <= read_free_row_q[bank];
        end
        if (drop_hit[bank]) begin
          free_row_q[bank][tail_q[bank]+POINTER_W'(read_free_valid_q[bank])] <= drop_free_ptr[ROW_W-1:0];
        end
      end
    end
  end

  // outputs; a read free counts from the cycle it is pushed, one after its grant
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_free_count[bank] = CELL_CNT_W'(count_q[bank])
          + CELL_CNT_W'(ptr_valid_q[0] && ptr_q[0][CELL_W-1-:BANK_W] == bank_t'(bank))
          + CELL_CNT_W'(ptr_valid_q[1] && ptr_q[1][CELL_W-1-:BANK_W] == bank_t'(bank));
    end
  end

  assign init_done   = init_done_q;
  assign alloc_ptr   = ptr_q;
  assign alloc_valid = ptr_valid_q;

endmodule

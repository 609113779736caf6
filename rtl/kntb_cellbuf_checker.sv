module kntb_cellbuf_checker
  import kntb_pkg::*;
#(
    parameter int unsigned WQ_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cells_ready,
    input logic descs_ready,
    input kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr,
    input logic [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_valid,
    input logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
    input logic [NUM_SLOTS-1:0] ing_cbuf_arrival_valid,
    input logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] ing_cbuf_arrival_data_credits,
    input logic [NUM_PORTS-1:0] read_grant,
    input kntb_cell_ptr_t [NUM_PORTS-1:0] read_grant_ptr,
    input logic [NUM_PORTS-1:0] read_grant_keep,
    input logic [NUM_PORTS-1:0] pop_grant,
    input logic drop_free_valid,
    input kntb_cell_ptr_t drop_free_ptr,
    input logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count,
    input logic [$clog2(WQ_DEPTH):0] wq_count,
    input logic write_plan_error,
    input logic [DESC_CNT_W-1:0] desc_free_count,
    input logic signed [11:0] committed_cells,
    input logic signed [11:0] committed_headers,
    input logic [11:0] headers_in_flight,
    input logic pool_overcommitted,
    input logic desc_take,
    input kntb_desc_idx_t desc_take_idx,
    input logic [kntb_cellbuf_pkg::FREE_SOURCES-1:0] desc_push,
    input kntb_desc_idx_t [kntb_cellbuf_pkg::FREE_SOURCES-1:0] desc_push_idx
);

  localparam logic signed [11:0] HEADER_LIMIT = 12'(HDR_QUEUE_DEPTH);

  // the handshake inputs can change between clock edges, so every property
  // below reads copies taken at the edge
  logic double_allocation_q;
  logic free_of_unheld_q;
  logic read_of_unheld_q;
  logic [NUM_SLOTS-1:0] wr_valid_q;
  logic [NUM_SLOTS-1:0] alloc_valid_q;
  logic [NUM_SLOTS-1:0] arrival_valid_q;
  logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] arrival_credits_q;
  logic [NUM_PORTS-1:0] pop_grant_q;
  logic [NUM_PORTS-1:0] read_grant_q;
  logic [NUM_PORTS-1:0] read_keep_q;
  logic [NUM_PORTS-1:0][BANK_W-1:0] read_grant_bank_q;

  // cells written and not yet freed
  logic [NUM_CELLS-1:0] cell_held_q;
  logic [NUM_CELLS-1:0] cell_held_d;
  logic double_allocation;
  logic free_of_unheld;
  logic read_of_unheld;
  logic [CELL_CNT_W:0] held_count;
  logic [CELL_CNT_W:0] free_total;
  logic [CELL_CNT_W:0] reads_pending;

  always_comb begin
    cell_held_d = cell_held_q;
    double_allocation = 1'b0;
    free_of_unheld = 1'b0;
    read_of_unheld = 1'b0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (read_grant[client]) begin
        read_of_unheld |= !cell_held_q[read_grant_ptr[client]];
      end
      if (read_grant[client] && !read_grant_keep[client]) begin
        free_of_unheld |= !cell_held_d[read_grant_ptr[client]];
        cell_held_d[read_grant_ptr[client]] = 1'b0;
      end
    end
    if (drop_free_valid) begin
      free_of_unheld |= !cell_held_d[drop_free_ptr];
      cell_held_d[drop_free_ptr] = 1'b0;
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (ing_cbuf_cell_wr_valid[slot]) begin
        double_allocation |= cell_held_d[cbuf_ing_cell_alloc_ptr[slot]];
        cell_held_d[cbuf_ing_cell_alloc_ptr[slot]] = 1'b1;
      end
    end
    held_count = '0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      held_count = held_count + (CELL_CNT_W + 1)'(cell_held_q[cell_index]);
    end
    free_total = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_total = free_total + (CELL_CNT_W + 1)'(bank_free_count[bank]);
    end
    // cells read in the last cycle are on their way to the free lists
    reads_pending = '0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      reads_pending = reads_pending + (CELL_CNT_W + 1)'(read_grant_q[client] && !read_keep_q[client]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_held_q <= '0;
      double_allocation_q <= 1'b0;
      free_of_unheld_q <= 1'b0;
      read_of_unheld_q <= 1'b0;
      wr_valid_q <= '0;
      alloc_valid_q <= '0;
      arrival_valid_q <= '0;
      pop_grant_q <= '0;
      read_grant_q <= '0;
      read_keep_q <= '0;
    end else begin
      cell_held_q <= cell_held_d;
      double_allocation_q <= double_allocation;
      free_of_unheld_q <= free_of_unheld;
      read_of_unheld_q <= read_of_unheld;
      wr_valid_q <= ing_cbuf_cell_wr_valid;
      alloc_valid_q <= cbuf_ing_cell_alloc_valid;
      arrival_valid_q <= ing_cbuf_arrival_valid;
      pop_grant_q <= pop_grant;
      read_grant_q <= read_grant;
      read_keep_q <= read_grant & read_grant_keep;
    end
  end

  always_ff @(posedge clk) begin
    arrival_credits_q <= ing_cbuf_arrival_data_credits;
    for (int client = 0; client < NUM_PORTS; client++) begin
      read_grant_bank_q[client] <= read_grant_ptr[client][CELL_W-1-:BANK_W];
    end
  end

  // cells
  a_cell_allocated_once :
  assert property (@(posedge clk) disable iff (!rst_n) !double_allocation_q);

  a_cell_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !free_of_unheld_q);

  a_read_of_held_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !read_of_unheld_q);

  a_free_count_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      cells_ready |-> held_count + free_total + reads_pending == (CELL_CNT_W + 1)'(NUM_CELLS));

  a_write_on_allocated_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid_q & ~alloc_valid_q) == '0);

  a_write_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_q[1] |-> wr_valid_q[0]);

  a_pointers_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      &cbuf_ing_cell_alloc_valid |-> cbuf_ing_cell_alloc_ptr[0] != cbuf_ing_cell_alloc_ptr[1]);

  // free lists, per bank, as the formal harness states them
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : gen_offer
    a_offered_cell_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        cbuf_ing_cell_alloc_valid[slot] |-> !cell_held_q[cbuf_ing_cell_alloc_ptr[slot]]);
  end

  logic [NUM_BANKS-1:0][CELL_CNT_W:0] bank_held;
  logic [NUM_BANKS-1:0][CELL_CNT_W:0] bank_reads_pending;

  always_comb begin
    bank_held = '0;
    bank_reads_pending = '0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      bank_held[cell_index/BANK_CELLS] += (CELL_CNT_W + 1)'(cell_held_q[cell_index]);
    end
    for (int client = 0; client < NUM_PORTS; client++) begin
      bank_reads_pending[read_grant_bank_q[client]] += (CELL_CNT_W + 1)'(read_grant_q[client] &&
          !read_keep_q[client]);
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    a_bank_free_count_consistent :
    assert property (@(posedge clk) disable iff (!rst_n)
        cells_ready |-> bank_held[bank] + (CELL_CNT_W + 1)'(bank_free_count[bank]) + bank_reads_pending[bank]
            == (CELL_CNT_W + 1)'(BANK_CELLS));
  end

  // descriptor free list: a take only while one is counted, never of a taken index, every index pushed back
  // once, and none lost
  localparam int unsigned PUSH_W = $clog2(kntb_cellbuf_pkg::FREE_SOURCES + 1);

  logic [NUM_DESCS-1:0] desc_taken_q;
  logic [PUSH_W-1:0] desc_pushing_q;
  logic [DESC_CNT_W-1:0] desc_taken_count;
  logic desc_push_of_free;
  logic desc_push_of_free_q;

  always_comb begin
    desc_taken_count = '0;
    for (int index = 0; index < NUM_DESCS; index++) begin
      desc_taken_count += DESC_CNT_W'(desc_taken_q[index]);
    end
    desc_push_of_free = 1'b0;
    for (int source = 0; source < kntb_cellbuf_pkg::FREE_SOURCES; source++) begin
      if (desc_push[source]) begin
        desc_push_of_free |= !desc_taken_q[desc_push_idx[source]];
        for (int other = 0; other < source; other++) begin
          desc_push_of_free |= desc_push[other] && desc_push_idx[other] == desc_push_idx[source];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_taken_q <= '0;
      desc_pushing_q <= '0;
      desc_push_of_free_q <= 1'b0;
    end else begin
      logic [PUSH_W-1:0] pushes;
      pushes = '0;
      for (int source = 0; source < kntb_cellbuf_pkg::FREE_SOURCES; source++) begin
        if (desc_push[source]) begin
          desc_taken_q[desc_push_idx[source]] <= 1'b0;
          pushes = pushes + PUSH_W'(1);
        end
      end
      if (desc_take) begin
        desc_taken_q[desc_take_idx] <= 1'b1;
      end
      desc_pushing_q <= pushes;
      desc_push_of_free_q <= desc_push_of_free;
    end
  end

  a_desc_take_counted :
  assert property (@(posedge clk) disable iff (!rst_n) desc_take |-> desc_free_count != '0);

  a_desc_take_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) desc_take |-> !desc_taken_q[desc_take_idx]);

  a_desc_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_push_of_free_q);

  a_desc_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      descs_ready |-> desc_taken_count + desc_free_count + DESC_CNT_W'(desc_pushing_q)
          == DESC_CNT_W'(NUM_DESCS));

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : gen_slot
    a_arrival_within_tlp_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        arrival_valid_q[slot] |-> arrival_credits_q[slot] <= TLP_DATA_CREDIT_W'(1024 / 4));
  end

  a_write_plan_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !write_plan_error);

  a_write_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count <= ($clog2(
      WQ_DEPTH
  ) + 1)'(WQ_DEPTH));

  // credits
  a_no_cell_overgrant :
  assert property (@(posedge clk) disable iff (!rst_n) committed_cells <= $signed(
      {1'b0, free_total}
  ));

  a_pools_within_size :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_overcommitted);

  a_no_header_overgrant :
  assert property (@(posedge clk) disable iff (!rst_n) descs_ready |-> committed_headers + $signed(
      headers_in_flight
  ) <= HEADER_LIMIT && committed_headers + $signed(
      headers_in_flight
  ) <= $signed(
      {3'b0, desc_free_count}
  ));


  // pops and cell reads inside the buffer
  a_pop_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop_grant_q));

  for (genvar first = 0; first < NUM_PORTS; first++) begin : gen_bank_pair
    for (genvar second = first + 1; second < NUM_PORTS; second++) begin : gen_second
      a_one_read_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_grant_q[first] && read_grant_q[second]
          |-> read_grant_bank_q[first] != read_grant_bank_q[second]);
    end
  end

endmodule

bind kntb_cellbuf kntb_cellbuf_checker #(
    .WQ_DEPTH(WQ_DEPTH)
) u_checker (.*);

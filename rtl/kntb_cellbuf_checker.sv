module kntb_cellbuf_checker
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0,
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
    input logic [NUM_SLOTS-1:0][7:0] ing_cbuf_arrival_data_credits,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
    input logic [NUM_PORTS-1:0] egr_cbuf_desc_rd_req,
    input kntb_class_e [NUM_PORTS-1:0] egr_cbuf_desc_rd_class,
    input logic [NUM_PORTS-1:0] cbuf_egr_desc_rd_gnt,
    input logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
    input logic [NUM_PORTS-1:0] egr_cbuf_cell_rd_req,
    input kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_cell_rd_ptr,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_cell_rd_tag,
    input logic [NUM_PORTS-1:0] cbuf_egr_cell_rd_gnt,
    input logic [NUM_PORTS-1:0] cbuf_egr_cell_valid,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_cell_tag,
    input logic drop_free_valid,
    input kntb_cell_ptr_t drop_free_ptr,
    input logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count,
    input logic [$clog2(WQ_DEPTH):0] wq_count,
    input logic [DESC_CNT_W-1:0] desc_free_count,
    input logic signed [11:0] committed_cells,
    input logic signed [11:0] committed_headers,
    input logic [11:0] headers_in_flight,
    input logic pool_overcommitted
);

  localparam logic signed [11:0] HEADER_LIMIT = 12'(HDR_QUEUE_DEPTH);

  // the handshake inputs can change between clock edges, so every property
  // below reads copies taken at the edge
  logic double_allocation_q;
  logic free_of_unheld_q;
  logic [NUM_SLOTS-1:0] wr_valid_q;
  logic [NUM_SLOTS-1:0] alloc_valid_q;
  logic [NUM_SLOTS-1:0] arrival_valid_q;
  logic [NUM_SLOTS-1:0][7:0] arrival_credits_q;
  logic [NUM_PORTS-1:0] desc_rd_req_q;
  logic [NUM_PORTS-1:0] desc_rd_gnt_q;
  logic [NUM_PORTS-1:0] desc_gnt_nonempty_q;
  logic [NUM_PORTS-1:0] cell_rd_req_q;
  logic [NUM_PORTS-1:0] cell_rd_gnt_q;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cell_rd_tag_q;
  logic [NUM_PORTS-1:0][BANK_W-1:0] cell_rd_bank_q;
  logic [NUM_PORTS-1:0] desc_valid_q;
  logic [NUM_PORTS-1:0] cell_valid_q;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cell_tag_q;

  // cells written and not yet freed
  logic [NUM_CELLS-1:0] cell_held_q;
  logic [NUM_CELLS-1:0] cell_held_d;
  logic double_allocation;
  logic free_of_unheld;
  logic [CELL_CNT_W:0] held_count;
  logic [CELL_CNT_W:0] free_total;
  logic [CELL_CNT_W:0] reads_pending;

  always_comb begin
    cell_held_d = cell_held_q;
    double_allocation = 1'b0;
    free_of_unheld = 1'b0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (cbuf_egr_cell_rd_gnt[client]) begin
        free_of_unheld |= !cell_held_d[egr_cbuf_cell_rd_ptr[client]];
        cell_held_d[egr_cbuf_cell_rd_ptr[client]] = 1'b0;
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
      reads_pending = reads_pending + (CELL_CNT_W + 1)'(cell_rd_gnt_q[client]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_held_q <= '0;
      double_allocation_q <= 1'b0;
      free_of_unheld_q <= 1'b0;
      wr_valid_q <= '0;
      alloc_valid_q <= '0;
      arrival_valid_q <= '0;
      desc_rd_req_q <= '0;
      desc_rd_gnt_q <= '0;
      desc_gnt_nonempty_q <= '0;
      cell_rd_req_q <= '0;
      cell_rd_gnt_q <= '0;
      desc_valid_q <= '0;
      cell_valid_q <= '0;
    end else begin
      cell_held_q <= cell_held_d;
      double_allocation_q <= double_allocation;
      free_of_unheld_q <= free_of_unheld;
      wr_valid_q <= ing_cbuf_cell_wr_valid;
      alloc_valid_q <= cbuf_ing_cell_alloc_valid;
      arrival_valid_q <= ing_cbuf_arrival_valid;
      desc_rd_req_q <= egr_cbuf_desc_rd_req;
      desc_rd_gnt_q <= cbuf_egr_desc_rd_gnt;
      for (int client = 0; client < NUM_PORTS; client++) begin
        desc_gnt_nonempty_q[client] <=
            cbuf_egr_voq_nonempty[client][egr_cbuf_desc_rd_class[client]];
      end
      cell_rd_req_q <= egr_cbuf_cell_rd_req;
      cell_rd_gnt_q <= cbuf_egr_cell_rd_gnt;
      desc_valid_q  <= cbuf_egr_desc_valid;
      cell_valid_q  <= cbuf_egr_cell_valid;
    end
  end

  always_ff @(posedge clk) begin
    arrival_credits_q <= ing_cbuf_arrival_data_credits;
    cell_rd_tag_q <= egr_cbuf_cell_rd_tag;
    cell_tag_q <= cbuf_egr_cell_tag;
    for (int client = 0; client < NUM_PORTS; client++) begin
      cell_rd_bank_q[client] <= egr_cbuf_cell_rd_ptr[client][CELL_W-1-:BANK_W];
    end
  end

  // cells
  a_cell_allocated_once :
  assert property (@(posedge clk) disable iff (!rst_n) !double_allocation_q);

  a_cell_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !free_of_unheld_q);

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

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : gen_slot
    a_arrival_within_tlp_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        arrival_valid_q[slot] |-> arrival_credits_q[slot] <= 8'(MAX_TLP_CELLS * 4));
  end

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

  // descriptor pops and cell_index reads
  a_pop_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(desc_rd_gnt_q));

  for (genvar client = 0; client < NUM_PORTS; client++) begin : gen_client
    a_pop_on_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_rd_gnt_q[client] |-> desc_rd_req_q[client] && desc_gnt_nonempty_q[client]);

    a_pop_returns_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_rd_gnt_q[client] |-> ##2 desc_valid_q[client]);

    a_pop_return_granted :
    assert property (@(posedge clk) disable iff (!rst_n) desc_valid_q[client] |-> $past(
        desc_rd_gnt_q[client], 2
    ));

    a_read_granted_on_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        cell_rd_gnt_q[client] |-> cell_rd_req_q[client] && client != PORT);

    a_read_returns_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        cell_rd_gnt_q[client]
        |-> ##2 cell_valid_q[client] && cell_tag_q[client] == $past(
        cell_rd_tag_q[client], 2
    ));

    a_read_return_granted :
    assert property (@(posedge clk) disable iff (!rst_n) cell_valid_q[client] |-> $past(
        cell_rd_gnt_q[client], 2
    ));
  end

  for (genvar first = 0; first < NUM_PORTS; first++) begin : gen_bank_pair
    for (genvar second = first + 1; second < NUM_PORTS; second++) begin : gen_second
      a_one_read_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          cell_rd_gnt_q[first] && cell_rd_gnt_q[second]
          |-> cell_rd_bank_q[first] != cell_rd_bank_q[second]);
    end
  end

endmodule

bind kntb_cellbuf kntb_cellbuf_checker #(
    .PORT    (PORT),
    .WQ_DEPTH(WQ_DEPTH)
) u_checker (.*);

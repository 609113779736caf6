module kntb_cellbuf_conserve_checker
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic cells_ready,
    input kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr,
    input logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
    input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead,
    input logic list_partial,
    input kntb_desc_idx_t list_idx,
    input logic [NUM_PORTS-1:0] read_grant,
    input kntb_cell_ptr_t [NUM_PORTS-1:0] read_grant_ptr,
    input logic [NUM_PORTS-1:0] read_grant_keep,
    input logic drop_free_valid,
    input kntb_cell_ptr_t drop_free_ptr,
    input logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count,
    input logic ing_cbuf_enq_valid,
    input logic cbuf_ing_enq_ready,
    input kntb_enq_op_e ing_cbuf_enq_op,
    input kntb_desc_idx_t ing_cbuf_enq_link_idx,
    input kntb_desc_idx_t cbuf_ing_enq_idx,
    input logic list_valid,
    input logic [CELL_CNT_W:0] split_used_q,
    input kntb_port_t ing_cbuf_enq_dest,
    input kntb_desc_t ing_cbuf_enq_desc,
    input logic ing_cbuf_drop_valid,
    input logic cbuf_ing_drop_ready,
    input logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells,
    input logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
    input logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] list_cells,
    input logic [TLP_CELL_CNT_W-1:0] list_num_cells,
    input logic [TLP_CELL_CNT_W-1:0] list_first,
    input kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
    input logic [kntb_cellbuf_pkg::FREE_SOURCES-1:0] desc_push,
    input kntb_desc_idx_t [kntb_cellbuf_pkg::FREE_SOURCES-1:0] desc_push_idx
);

  // free cells counted by the banks
  logic [CELL_CNT_W:0] free_total;

  always_comb begin
    free_total = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_total = free_total + (CELL_CNT_W + 1)'(bank_free_count[bank]);
    end
  end

  // cell conservation
  // Every cell is in exactly one state of the shadow below, moved by the events of the buffer's own ports and
  // lists. Free cells counted by the banks, plus cells written and not yet enqueued or dropped (the write queue
  // among them), cells owned by queued descriptors, cells of held descriptors (charged to the split-read pool)
  // and cells on their way back to the free lists must add up to the buffer.
  typedef enum logic [2:0] {
    CELL_FREE,
    CELL_ARRIVING,
    CELL_OWNED,
    CELL_HELD,
    CELL_RELEASING,
    CELL_READING
  } cell_state_e;

  cell_state_e cell_state_q[NUM_CELLS];
  logic [NUM_DESCS-1:0] partial_asked_q;
  logic [TLP_CELL_CNT_W-1:0] lead_asked_q[NUM_DESCS];
  cell_state_e cell_state_d[NUM_CELLS];
  kntb_desc_idx_t cell_owner_q[NUM_CELLS];
  kntb_desc_idx_t cell_owner_d[NUM_CELLS];
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] desc_cells_q[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] desc_num_cells_q[NUM_DESCS];
  logic ownership_error;
  logic ownership_error_q;
  logic [CELL_CNT_W:0] arriving_count;
  logic [CELL_CNT_W:0] owned_count;
  logic [CELL_CNT_W:0] split_count;
  logic [CELL_CNT_W:0] returning_count;
  logic enq_fire;
  logic enq_owns;
  logic [TLP_CELL_CNT_W-1:0] enq_num_cells;

  function automatic logic [TLP_CELL_CNT_W-1:0] cells_of(input kntb_desc_t desc);
    logic [TLP_DATA_CREDIT_W-1:0] credits;
    credits = data_credits(desc.length);
    return tlp_has_data(desc.tlp_type) ? TLP_CELL_CNT_W'((10'(credits) + 10'd3) >> 2) : '0;
  endfunction

  assign enq_fire = ing_cbuf_enq_valid && cbuf_ing_enq_ready;
  assign enq_num_cells = cells_of(ing_cbuf_enq_desc);
  // a descriptor of the local queue gave its cells back with a drop
  assign enq_owns = enq_fire && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD}
      && ing_cbuf_enq_dest != kntb_port_t'(PORT) && enq_num_cells != '0;

  always_comb begin
    cell_state_d = cell_state_q;
    cell_owner_d = cell_owner_q;
    ownership_error = 1'b0;

    // reads of the last cycle and the cell release reach the free lists
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      if (cell_state_q[cell_index] == CELL_READING) begin
        cell_state_d[cell_index] = CELL_FREE;
      end
    end
    if (drop_free_valid) begin
      ownership_error |= cell_state_d[drop_free_ptr] != CELL_RELEASING;
      cell_state_d[drop_free_ptr] = CELL_FREE;
    end

    // ingress writes take free cells
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (ing_cbuf_cell_wr_valid[slot]) begin
        ownership_error |= cell_state_d[cbuf_ing_cell_alloc_ptr[slot]] != CELL_FREE;
        cell_state_d[cbuf_ing_cell_alloc_ptr[slot]] = CELL_ARRIVING;
      end
    end

    // reads name owned cells, and a read without keep gives the cell back
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (read_grant[client]) begin
        ownership_error |= cell_state_d[read_grant_ptr[client]] != CELL_OWNED;
        if (!read_grant_keep[client]) begin
          cell_state_d[read_grant_ptr[client]] = CELL_READING;
        end
      end
    end

    // cells of descriptors freed with their cells, from the first one the descriptor still owns
    if (list_valid) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < list_num_cells) begin
          logic [CELL_W-1:0] listed_cell;
          listed_cell = list_cells[3'(list_first)+3'(number)];
          ownership_error |= !(cell_state_d[listed_cell] inside {CELL_OWNED, CELL_HELD});
          cell_state_d[listed_cell] = CELL_RELEASING;
        end
      end
    end

    // a held completion linked into its queue
    if (enq_fire && ing_cbuf_enq_op == ENQ_LINK) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < desc_num_cells_q[ing_cbuf_enq_link_idx]) begin
          logic [CELL_W-1:0] named_cell;
          named_cell = desc_cells_q[ing_cbuf_enq_link_idx][number];
          if (cell_state_d[named_cell] == CELL_HELD && cell_owner_d[named_cell] == ing_cbuf_enq_link_idx) begin
            cell_state_d[named_cell] = CELL_OWNED;
          end
        end
      end
    end

    // enqueues take the cells their ingress wrote
    if (enq_owns) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < enq_num_cells) begin
          ownership_error |= cell_state_d[ing_cbuf_enq_desc.cells[number]] != CELL_ARRIVING;
          cell_state_d[ing_cbuf_enq_desc.cells[number]] =
              (ing_cbuf_enq_op == ENQ_HOLD) ? CELL_HELD : CELL_OWNED;
          cell_owner_d[ing_cbuf_enq_desc.cells[number]] = cbuf_ing_enq_idx;
        end
      end
    end

    // drops give back cells that no descriptor took
    if (ing_cbuf_drop_valid && cbuf_ing_drop_ready) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < ing_cbuf_drop_num_cells) begin
          ownership_error |= cell_state_d[ing_cbuf_drop_cells[number]] != CELL_ARRIVING;
          cell_state_d[ing_cbuf_drop_cells[number]] = CELL_RELEASING;
        end
      end
    end

    // A client free without cells comes after every cell of the descriptor was read. The leading cells of a
    // partial free that the buffer has not yet released are left to that free.
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_free_valid[client] && !egr_cbuf_free_cells[client] &&
          egr_cbuf_free_lead[client] == '0) begin
        for (int number = 0; number < MAX_TLP_CELLS; number++) begin
          if (TLP_CELL_CNT_W'(number) < desc_num_cells_q[egr_cbuf_free_idx[client]] &&
              !(partial_asked_q[egr_cbuf_free_idx[client]]
              && TLP_CELL_CNT_W'(number) < lead_asked_q[egr_cbuf_free_idx[client]])) begin
            logic [CELL_W-1:0] named_cell;
            named_cell = desc_cells_q[egr_cbuf_free_idx[client]][number];
            ownership_error |= cell_state_q[named_cell] inside {CELL_OWNED, CELL_HELD}
                && cell_owner_q[named_cell] == egr_cbuf_free_idx[client];
          end
        end
      end
    end
  end

  always_comb begin
    arriving_count = '0;
    owned_count = '0;
    split_count = '0;
    returning_count = '0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      arriving_count += (CELL_CNT_W + 1)'(cell_state_q[cell_index] == CELL_ARRIVING);
      owned_count += (CELL_CNT_W + 1)'(cell_state_q[cell_index] == CELL_OWNED);
      split_count += (CELL_CNT_W + 1)'(cell_state_q[cell_index] == CELL_HELD);
      returning_count += (CELL_CNT_W + 1)'(cell_state_q[cell_index] inside {CELL_RELEASING, CELL_READING});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
        cell_state_q[cell_index] <= CELL_FREE;
        cell_owner_q[cell_index] <= '0;
      end
      for (int index = 0; index < NUM_DESCS; index++) begin
        desc_num_cells_q[index] <= '0;
      end
      ownership_error_q <= 1'b0;
    end else begin
      cell_state_q <= cell_state_d;
      cell_owner_q <= cell_owner_d;
      ownership_error_q <= ownership_error;
      if (enq_fire && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD, ENQ_SYNTH}) begin
        desc_cells_q[cbuf_ing_enq_idx] <= ing_cbuf_enq_desc.cells;
        desc_num_cells_q[cbuf_ing_enq_idx] <= enq_owns ? enq_num_cells : '0;
      end
      if (list_valid && list_partial) begin
        desc_cells_q[list_idx] <= desc_cells_q[list_idx] >> (CELL_W * list_num_cells);
        desc_num_cells_q[list_idx] <= desc_num_cells_q[list_idx] - list_num_cells;
      end
    end
  end

  // partial frees
  // A partial free names a descriptor that holds more cells than it gives back, and its list is exactly the
  // leading cells. From then on the descriptor owns only the cells after them, and its last free lists exactly
  // those.
  logic [NUM_DESCS-1:0] partial_q;
  logic partial_error;
  logic partial_error_q;
  logic kept_error;
  logic kept_error_q;

  always_comb begin
    partial_error = 1'b0;
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_free_valid[client] && egr_cbuf_free_lead[client] != '0) begin
        partial_error |= egr_cbuf_free_cells[client] || egr_cbuf_free_answer[client];
        partial_error |= client == PORT;
        partial_error |= egr_cbuf_free_lead[client] >= desc_num_cells_q[egr_cbuf_free_idx[client]];
      end
    end
    // a descriptor goes back to the free list only after its partial free has been released
    for (int source = 0; source < kntb_cellbuf_pkg::FREE_SOURCES; source++) begin
      partial_error |= desc_push[source] && partial_asked_q[desc_push_idx[source]];
    end
    if (list_valid) begin
      if (list_partial) begin
        partial_error |= list_num_cells != lead_asked_q[list_idx];
      end else begin
        partial_error |= partial_q[list_idx] && list_num_cells != desc_num_cells_q[list_idx];
      end
      partial_error |= list_partial && list_first != '0;
      partial_error |= list_first + list_num_cells > TLP_CELL_CNT_W'(MAX_TLP_CELLS);
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < list_num_cells) begin
          partial_error |= (list_partial || partial_q[list_idx])
              && list_cells[3'(list_first)+3'(number)] != desc_cells_q[list_idx][number];
        end
      end
    end
  end

  // every cell a partly freed descriptor owns is one of its kept cells; a kept cell may be given back earlier
  // by its last read
  always_comb begin
    kept_error = 1'b0;
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      kntb_desc_idx_t owner;
      logic kept;
      owner = cell_owner_q[cell_index];
      kept  = 1'b0;
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        kept |= TLP_CELL_CNT_W'(number) < desc_num_cells_q[owner]
            && desc_cells_q[owner][number] == CELL_W'(cell_index);
      end
      kept_error |= partial_q[owner] && cell_state_q[cell_index] inside {CELL_OWNED, CELL_HELD} && !kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= '0;
      partial_asked_q <= '0;
      partial_error_q <= 1'b0;
      kept_error_q <= 1'b0;
    end else begin
      partial_error_q <= partial_error;
      kept_error_q <= kept_error;
      if (enq_fire && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD, ENQ_SYNTH}) begin
        partial_q[cbuf_ing_enq_idx] <= 1'b0;
      end
      for (int client = 0; client < NUM_PORTS; client++) begin
        if (egr_cbuf_free_valid[client] && egr_cbuf_free_lead[client] != '0) begin
          partial_asked_q[egr_cbuf_free_idx[client]] <= 1'b1;
        end
      end
      if (list_valid && list_partial) begin
        partial_q[list_idx] <= 1'b1;
        partial_asked_q[list_idx] <= 1'b0;
      end
      if (list_valid && !list_partial) begin
        partial_q[list_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_free_valid[client] && egr_cbuf_free_lead[client] != '0) begin
        lead_asked_q[egr_cbuf_free_idx[client]] <= egr_cbuf_free_lead[client];
      end
    end
  end

  a_partial_free_leading :
  assert property (@(posedge clk) disable iff (!rst_n) !partial_error_q);

  a_partial_owns_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !kept_error_q);

  a_cell_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      cells_ready |-> free_total + arriving_count + owned_count + split_count + returning_count
          == (CELL_CNT_W + 1)'(NUM_CELLS));

  a_cell_owned_once :
  assert property (@(posedge clk) disable iff (!rst_n) !ownership_error_q);

  a_split_cells_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) split_count <= split_used_q);

endmodule

bind kntb_cellbuf kntb_cellbuf_conserve_checker #(
    .PORT(PORT)
) u_conserve_checker (.*);

module cellbuf_free_harness
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
#(
  // each proof keeps one of the two lists
  parameter bit CHECK_CELLS = 1'b1,
  parameter bit CHECK_DESCS = 1'b1
) (
  input logic clk,

  // ingress writes and cell frees
  input logic [NUM_SLOTS-1:0] alloc_use,
  input logic [NUM_BANKS-1:0] read_free_valid,
  input logic [NUM_BANKS-1:0][ROW_W-1:0] read_free_row,
  input logic drop_free_valid,
  input kntb_cell_ptr_t drop_free_ptr,

  // descriptor takes and frees
  input logic desc_take,
  input logic [FREE_SOURCES-1:0] desc_push_valid,
  input kntb_desc_idx_t [FREE_SOURCES-1:0] desc_push_idx
);

  localparam int unsigned ROWS = 2;
  localparam int unsigned DESCS = 4;
  localparam int unsigned CELLS = NUM_BANKS * ROWS;
  localparam int unsigned HELD_W = $clog2(CELLS + 1);
  localparam int unsigned DESC_HELD_W = $clog2(DESCS + 1);

  logic [1:0] reset_count = '0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end
  assign rst_n = (reset_count == 2'd3);

  function automatic int unsigned cell_of(input kntb_cell_ptr_t ptr);
    return int'(ptr[CELL_W-1-:BANK_W]) * ROWS + int'(ptr[ROW_W-1:0]);
  endfunction

  // cell free lists
  if (CHECK_CELLS) begin : g_cells
    logic cells_ready;
    kntb_cell_ptr_t [NUM_SLOTS-1:0] alloc_ptr;
    logic [NUM_SLOTS-1:0] alloc_valid;
    logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count;

    kntb_cellbuf_alloc #(
      .ROWS(ROWS)
    ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (cells_ready),
      .alloc_ptr      (alloc_ptr),
      .alloc_valid    (alloc_valid),
      .alloc_use      (alloc_use),
      .read_free_valid(read_free_valid),
      .read_free_row  (read_free_row),
      .drop_free_valid(drop_free_valid),
      .drop_free_ptr  (drop_free_ptr),
      .bank_free_count(bank_free_count)
    );

    // cells written by the ingress and not yet freed, and read frees on their way into the lists
    logic [CELLS-1:0] held_q;
    logic [CELLS-1:0] freed_q;
    logic [NUM_BANKS-1:0] reading_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q <= '0;
        freed_q <= '0;
        reading_q <= '0;
      end else begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (read_free_valid[bank]) begin
            held_q[bank*ROWS+int'(read_free_row[bank])] <= 1'b0;
            freed_q[bank*ROWS+int'(read_free_row[bank])] <= 1'b1;
          end
        end
        if (drop_free_valid) begin
          held_q[cell_of(drop_free_ptr)] <= 1'b0;
          freed_q[cell_of(drop_free_ptr)] <= 1'b1;
        end
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (alloc_use[slot]) held_q[cell_of(alloc_ptr[slot])] <= 1'b1;
        end
        reading_q <= read_free_valid;
      end
    end

    // the ingress writes only on an offered pointer, and frees only cells it holds, each once
    always_comb begin
      if (!rst_n) begin
        assume (alloc_use == '0);
        assume (read_free_valid == '0);
        assume (!drop_free_valid);
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (alloc_use[slot]) assume (alloc_valid[slot]);
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (read_free_valid[bank]) begin
          assume (int'(read_free_row[bank]) < ROWS);
          assume (held_q[bank*ROWS+int'(read_free_row[bank])]);
        end
      end
      if (drop_free_valid) begin
        assume (int'(drop_free_ptr[ROW_W-1:0]) < ROWS);
        assume (held_q[cell_of(drop_free_ptr)]);
        assume (!read_free_valid[drop_free_ptr[CELL_W-1-:BANK_W]]
                || read_free_row[drop_free_ptr[CELL_W-1-:BANK_W]] != drop_free_ptr[ROW_W-1:0]);
      end
    end

    // an offered pointer names a cell that is neither held nor offered twice, and no cell is lost
    always_comb begin
      if (rst_n) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (alloc_valid[slot]) begin
            assert (int'(alloc_ptr[slot][ROW_W-1:0]) < ROWS);
            assert (!held_q[cell_of(alloc_ptr[slot])]);
          end
        end
        if (&alloc_valid) assert (alloc_ptr[0] != alloc_ptr[1]);
        if (cells_ready) begin
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            logic [HELD_W-1:0] held;
            held = '0;
            for (int row = 0; row < ROWS; row++) held = held + HELD_W'(held_q[bank*ROWS+row]);
            assert (CELL_CNT_W'(held) + bank_free_count[bank] + CELL_CNT_W'(reading_q[bank])
                    == CELL_CNT_W'(ROWS));
          end
        end
      end
    end

    // every cell held at once, and a freed cell written again
    always_comb begin
      if (rst_n) begin
        cover (held_q == '1);
        cover (alloc_use[0] && freed_q[cell_of(alloc_ptr[0])]);
      end
    end
  end

  // descriptor free list
  if (CHECK_DESCS) begin : g_descs
    logic descs_ready;
    kntb_desc_idx_t desc_head;
    logic [DESC_CNT_W-1:0] desc_free_count;

    kntb_cellbuf_desc_free #(
      .DESCS(DESCS)
    ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (descs_ready),
      .take      (desc_take),
      .head_idx  (desc_head),
      .push_valid(desc_push_valid),
      .push_idx  (desc_push_idx),
      .free_count(desc_free_count)
    );

    logic [DESCS-1:0] desc_held_q;
    logic [DESCS-1:0] desc_freed_q;
    logic [DESC_HELD_W-1:0] desc_pushing_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        desc_held_q <= '0;
        desc_freed_q <= '0;
        desc_pushing_q <= '0;
      end else begin
        logic [DESC_HELD_W-1:0] pushes;
        pushes = '0;
        for (int source = 0; source < FREE_SOURCES; source++) begin
          if (desc_push_valid[source]) begin
            desc_held_q[desc_push_idx[source]] <= 1'b0;
            desc_freed_q[desc_push_idx[source]] <= 1'b1;
            pushes = pushes + DESC_HELD_W'(1);
          end
        end
        if (desc_take) desc_held_q[desc_head] <= 1'b1;
        desc_pushing_q <= pushes;
      end
    end

    // a take only while the count is not zero, and every index freed once, by one source
    always_comb begin
      if (!rst_n || !descs_ready) begin
        assume (!desc_take);
        assume (desc_push_valid == '0);
      end
      if (desc_take) assume (desc_free_count != '0);
      for (int source = 0; source < FREE_SOURCES; source++) begin
        if (desc_push_valid[source]) begin
          assume (int'(desc_push_idx[source]) < DESCS);
          assume (desc_held_q[desc_push_idx[source]]);
          for (int other = 0; other < source; other++) begin
            if (desc_push_valid[other]) assume (desc_push_idx[other] != desc_push_idx[source]);
          end
        end
      end
    end

    // a taken index is neither held nor out of range, and no index is lost
    always_comb begin
      if (rst_n && descs_ready) begin
        logic [DESC_HELD_W-1:0] held;
        held = '0;
        for (int index = 0; index < DESCS; index++) held = held + DESC_HELD_W'(desc_held_q[index]);
        if (desc_take) begin
          assert (int'(desc_head) < DESCS);
          assert (!desc_held_q[desc_head]);
        end
        assert (DESC_CNT_W'(held) + desc_free_count + DESC_CNT_W'(desc_pushing_q) == DESC_CNT_W'(DESCS));
      end
    end

    // every index taken at once, four indexes freed in one cycle, and a freed index taken again
    always_comb begin
      if (rst_n) begin
        cover (desc_held_q == '1);
        cover ($countones(desc_push_valid) == DESCS);
        cover (desc_take && int'(desc_head) < DESCS && desc_freed_q[desc_head]);
      end
    end
  end

endmodule

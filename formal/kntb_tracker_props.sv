module kntb_tracker_props
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned RESERVED = TRK_RESERVED_PER_SOURCE,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] trk_egr_avail,
    input kntb_trk_tag_t trk_egr_free_tag,
    input logic egr_trk_alloc_valid,
    input logic trk_ing_lookup_ready,
    input kntb_trk_status_t status_q[ENTRIES],
    input kntb_trk_tag_t free_fifo_q[ENTRIES],
    input logic [INDEX_W:0] free_rd_ptr_q,
    input logic [INDEX_W:0] free_wr_ptr_q,
    input logic [COUNT_W-1:0] source_used_q[NUM_PORTS],
    input logic [COUNT_W-1:0] shared_used_q
);

  localparam int unsigned SHARED = ENTRIES - (NUM_PORTS - 1) * RESERVED;

  // bookkeeping recomputed from the entries
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INDEX_W-1:0] index_t;

  logic [INDEX_W:0] free_span;
  count_t free_count;
  count_t held_count;
  count_t expected_shared;
  count_t held_by[NUM_PORTS];
  count_t listed[ENTRIES];
  index_t slot_index;
  logic free_generations_ok;
  logic held_generations_ok;

  always_comb begin
    free_span = free_wr_ptr_q - free_rd_ptr_q;
    free_count = count_t'(free_span);
    held_count = '0;
    expected_shared = '0;
    slot_index = '0;
    free_generations_ok = 1'b1;
    held_generations_ok = 1'b1;
    for (int source = 0; source < NUM_PORTS; source++) held_by[source] = '0;
    for (int entry = 0; entry < ENTRIES; entry++) listed[entry] = '0;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      slot_index = free_rd_ptr_q[INDEX_W-1:0] + index_t'(slot);
      if (count_t'(slot) < free_count) begin
        listed[free_fifo_q[slot_index].index[INDEX_W-1:0]] += 1'b1;
        if (free_fifo_q[slot_index].generation == '0) begin
          free_generations_ok = 1'b0;
        end
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (status_q[entry].state != TRK_FREE) begin
        held_count += 1'b1;
        held_by[status_q[entry].source] += 1'b1;
        if (status_q[entry].generation == '0) held_generations_ok = 1'b0;
      end
    end
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (held_by[source] > count_t'(RESERVED)) begin
        expected_shared += held_by[source] - count_t'(RESERVED);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // no entry allocated twice
      if (egr_trk_alloc_valid) begin
        assert (status_q[trk_egr_free_tag.index[INDEX_W-1:0]].state == TRK_FREE);
      end
      if (|trk_egr_avail) begin
        assert (free_count != '0);
      end

      // no entry lost or listed twice
      for (int entry = 0; entry < ENTRIES; entry++) begin
        assert (listed[entry] + count_t'(status_q[entry].state != TRK_FREE) == count_t'(1));
        assert (status_q[entry].state inside {TRK_FREE, TRK_ACTIVE});
      end
      assert (free_count + held_count == count_t'(ENTRIES));

      // generation never 00
      assert (free_generations_ok && held_generations_ok);
      if (free_count != '0) begin
        assert (trk_egr_free_tag.generation != '0);
      end

      // reservations
      for (int source = 0; source < NUM_PORTS; source++) begin
        assert (source_used_q[source] == held_by[source]);
        // avail is first computed in the cycle that lookups open
        if (!trk_ing_lookup_ready) begin
          assert (!trk_egr_avail[source]);
        end else begin
          assert (trk_egr_avail[source] == (source != PORT &&
              (source_used_q[source] < count_t'(RESERVED) ||
               shared_used_q < count_t'(SHARED))));
          if (source != PORT && source_used_q[source] < count_t'(RESERVED)) begin
            assert (trk_egr_avail[source]);
          end
        end
      end
      assert (held_by[PORT] == '0);
      assert (shared_used_q == expected_shared && expected_shared <= count_t'(SHARED));
    end
  end

endmodule

bind kntb_tracker kntb_tracker_props #(
    .PORT    (PORT),
    .ENTRIES (ENTRIES),
    .RESERVED(RESERVED)
) u_tracker_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .trk_egr_avail       (trk_egr_avail),
    .trk_egr_free_tag    (trk_egr_free_tag),
    .egr_trk_alloc_valid (egr_trk_alloc_valid),
    .trk_ing_lookup_ready(trk_ing_lookup_ready),
    .status_q            (status_q),
    .free_fifo_q         (free_fifo_q),
    .free_rd_ptr_q       (free_rd_ptr_q),
    .free_wr_ptr_q       (free_wr_ptr_q),
    .source_used_q       (source_used_q),
    .shared_used_q       (shared_used_q)
);

// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_tracker_checker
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
    input kntb_port_t alloc_source,
    input logic ing_trk_lookup_valid,
    input logic trk_ing_lookup_ready,
    input logic trk_ing_result_valid,
    input logic result_hit,
    input logic result_last,
    input logic err_valid,
    input kntb_trk_status_t status_q[ENTRIES],
    input kntb_trk_tag_t free_fifo_q[ENTRIES],
    input logic [INDEX_W:0] free_rd_ptr_q,
    input logic [INDEX_W:0] free_wr_ptr_q,
    input logic [COUNT_W-1:0] source_used_q[NUM_PORTS],
    input logic [COUNT_W-1:0] shared_used_q
);

  localparam int unsigned SHARED = ENTRIES - (NUM_PORTS - 1) * RESERVED;

  // bookkeeping recomputed from the entries
  logic [INDEX_W:0] free_span;
  int free_count;
  int held_count;
  int expected_shared;
  int held_by[NUM_PORTS];
  int listed[ENTRIES];
  logic free_generations_ok;
  logic held_generations_ok;

  always_comb begin
    free_span = free_wr_ptr_q - free_rd_ptr_q;
    free_count = int'(free_span);
    held_count = 0;
    expected_shared = 0;
    free_generations_ok = 1'b1;
    held_generations_ok = 1'b1;
    for (int source = 0; source < NUM_PORTS; source++) held_by[source] = 0;
    for (int entry = 0; entry < ENTRIES; entry++) listed[entry] = 0;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      if (slot < free_count) begin
        listed[free_fifo_q[(int'(free_rd_ptr_q)+slot)%ENTRIES].index[INDEX_W-1:0]]++;
        if (free_fifo_q[(int'(free_rd_ptr_q)+slot)%ENTRIES].generation == '0) begin
          free_generations_ok = 1'b0;
        end
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (status_q[entry].state != TRK_FREE) begin
        held_count++;
        held_by[status_q[entry].source]++;
        if (status_q[entry].generation == '0) held_generations_ok = 1'b0;
      end
    end
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (held_by[source] > int'(RESERVED)) expected_shared += held_by[source] - int'(RESERVED);
    end
  end

  // allocation handshake
  a_alloc_when_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_alloc_valid |-> trk_egr_avail[alloc_source]);

  a_alloc_takes_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_trk_alloc_valid |-> status_q[trk_egr_free_tag.index[INDEX_W-1:0]].state == TRK_FREE);

  a_avail_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) |trk_egr_avail |-> free_count > 0);

  // no entry lost or listed twice
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    a_free_or_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        listed[entry] + int'(status_q[entry].state != TRK_FREE) == 1);
  end

  // quarantine is not entered yet
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_state
    a_state_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_q[entry].state inside {TRK_FREE, TRK_ACTIVE});
  end

  a_count_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) free_count + held_count == int'(ENTRIES));

  // generation 00 never appears in a 10-bit tag
  a_generation_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) free_generations_ok && held_generations_ok);

  a_free_tag_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count > 0 |-> trk_egr_free_tag.generation != '0);

  // reservations
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    a_used_matches_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(source_used_q[source]) == held_by[source]);

    a_avail_closed_in_startup :
    assert property (@(posedge clk) disable iff (!rst_n)
        !trk_ing_lookup_ready |-> !trk_egr_avail[source]);

    a_avail_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ing_lookup_ready |-> trk_egr_avail[source] == (source != PORT &&
            (int'(source_used_q[source]) < int'(RESERVED) || int'(shared_used_q) < int'(SHARED))));

    a_reserve_respected :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ing_lookup_ready && source != PORT && int'(source_used_q[source]) < int'(RESERVED) |->
            trk_egr_avail[source]);
  end

  a_own_port_holds_none :
  assert property (@(posedge clk) disable iff (!rst_n) held_by[PORT] == 0);

  a_shared_matches_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(shared_used_q) == expected_shared && expected_shared <= int'(SHARED));

  // lookup results two cycles after acceptance
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_lookup_valid && trk_ing_lookup_ready |-> ##2 trk_ing_result_valid);

  a_result_requested :
  assert property (@(posedge clk) disable iff (!rst_n) trk_ing_result_valid |-> $past(
      ing_trk_lookup_valid && trk_ing_lookup_ready, 2
  ));

  // misses are logged by the ingress
  a_no_error_event :
  assert property (@(posedge clk) disable iff (!rst_n) !err_valid);

  a_last_only_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ing_result_valid && result_last |-> result_hit);

endmodule

bind kntb_tracker kntb_tracker_checker #(
    .PORT    (PORT),
    .ENTRIES (ENTRIES),
    .RESERVED(RESERVED)
) u_tracker_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .trk_egr_avail       (trk_egr_avail),
    .trk_egr_free_tag    (trk_egr_free_tag),
    .egr_trk_alloc_valid (egr_trk_alloc_valid),
    .alloc_source        (egr_trk_alloc_entry.source),
    .ing_trk_lookup_valid(ing_trk_lookup_valid),
    .trk_ing_lookup_ready(trk_ing_lookup_ready),
    .trk_ing_result_valid(trk_ing_result_valid),
    .result_hit          (trk_ing_result.hit),
    .result_last         (trk_ing_result.last),
    .err_valid           (trk_regs_err.valid),
    .status_q            (status_q),
    .free_fifo_q         (free_fifo_q),
    .free_rd_ptr_q       (free_rd_ptr_q),
    .free_wr_ptr_q       (free_wr_ptr_q),
    .source_used_q       (source_used_q),
    .shared_used_q       (shared_used_q)
);

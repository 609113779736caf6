// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_ingress_checker
  import kntb_pkg::*;
  import kntb_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_valid,
    input logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
    input logic [NUM_SLOTS-1:0] ing_cbuf_arrival_valid,
    input logic ing_cbuf_enq_valid,
    input logic cbuf_ing_enq_ready,
    input kntb_desc_t ing_cbuf_enq_desc,
    input kntb_port_t ing_cbuf_enq_dest,
    input kntb_class_e ing_cbuf_enq_class,
    input kntb_enq_op_e ing_cbuf_enq_op,
    input logic ing_cbuf_drop_valid,
    input logic cbuf_ing_drop_ready,
    input logic ing_cbuf_drop_cells_only,
    input logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
    input logic ing_trk_lookup_valid,
    input logic trk_ing_lookup_ready,
    input kntb_tlp_hdr_t ing_trk_lookup_hdr,
    input logic ing_regs_err_valid,
    input kntb_err_code_e ing_regs_err_code,

    input logic [NUM_SLOTS-1:0] rx_hq_push_valid,
    input logic [HQ_IDX_W:0] hq_occupancy,
    input logic [HQ_IDX_W:0] cpl_unsent_q,
    input logic lookup_hq_advance,
    input logic lookup_hold,
    input logic regs_ing_lookup_commit,
    input logic stage4_advance,
    input logic decide_enq,
    input logic decide_drop,
    input logic decide_cells_only,
    input logic [TRK_RESULT_DEPTH_W:0] trk_fifo_count,

    input logic fenced_q,
    input logic ing_trk_lookup_idle,
    input logic [NUM_PORTS-1:0] unavail_q,
    input logic blocked_q,
    input logic rx_hq_push_discard,
    input kntb_route_e stage4_route,
    input logic stage4_discard,
    input kntb_tlp_type_e stage4_type,
    input kntb_port_t decide_dest,
    input kntb_local_kind_e decide_local_kind
);

  localparam int unsigned FLIGHT_W = HQ_IDX_W + 2;

  logic [FLIGHT_W-1:0] headers_in_flight;
  logic header_end;

  // links, frees and error completions of the tracker end no received header
  assign header_end = (ing_cbuf_enq_valid && cbuf_ing_enq_ready &&
                       ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD}) ||
      (ing_cbuf_drop_valid && cbuf_ing_drop_ready && !ing_cbuf_drop_cells_only);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headers_in_flight <= '0;
    end else begin
      headers_in_flight <= headers_in_flight + FLIGHT_W'(ing_cbuf_arrival_valid[0]) +
          FLIGHT_W'(ing_cbuf_arrival_valid[1]) - FLIGHT_W'(header_end);
    end
  end

  // header queue
  hq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hq_occupancy + (HQ_IDX_W + 1)'(rx_hq_push_valid[0]) + (HQ_IDX_W + 1)'(rx_hq_push_valid[1]))
      <= (HQ_IDX_W + 1)'(HDR_QUEUE_DEPTH));

  hq_push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rx_hq_push_valid[1] |-> rx_hq_push_valid[0]);

  // every header ends once
  header_single_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage4_advance |-> (decide_enq != (decide_drop && !decide_cells_only)));

  // the credit account pairs a header drop with the oldest arrival charge
  header_end_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ing_cbuf_enq_valid && cbuf_ing_enq_ready && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD} &&
      ing_cbuf_drop_valid && cbuf_ing_drop_ready && !ing_cbuf_drop_cells_only));

  cells_only_with_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage4_advance && decide_drop && decide_cells_only |-> decide_enq);

  header_end_after_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) header_end |-> headers_in_flight != '0);

  headers_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    headers_in_flight <= FLIGHT_W'(HDR_QUEUE_DEPTH));

  // cell writes
  cell_write_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_cbuf_cell_wr_valid[1] |-> ing_cbuf_cell_wr_valid[0]);

  cell_write_pointer_valid_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_cbuf_cell_wr_valid[0] |-> cbuf_ing_cell_alloc_valid[0]);

  cell_write_pointer_valid_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_cbuf_cell_wr_valid[1] |-> cbuf_ing_cell_alloc_valid[1]);

  drop_cells_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_cbuf_drop_valid |-> ing_cbuf_drop_num_cells <= TLP_CELL_CNT_W'(MAX_TLP_CELLS));

  // lookup hold
  lookup_hold_respected :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_hold |-> !lookup_hq_advance);

  lookup_commit_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_ing_lookup_commit |-> lookup_hold || fenced_q);

  // handshakes
  enq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_cbuf_enq_valid && !cbuf_ing_enq_ready |=>
      ing_cbuf_enq_valid && $stable(
      ing_cbuf_enq_desc
  ) && $stable(
      ing_cbuf_enq_dest
  ) && $stable(
      ing_cbuf_enq_class
  ));

  drop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_cbuf_drop_valid && !cbuf_ing_drop_ready |=>
      ing_cbuf_drop_valid && $stable(
      ing_cbuf_drop_num_cells
  ) && $stable(
      ing_cbuf_drop_cells_only
  ));

  trk_lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_lookup_valid && !trk_ing_lookup_ready |=>
      ing_trk_lookup_valid && $stable(
      ing_trk_lookup_hdr
  ));

  trk_results_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_fifo_count <= (TRK_RESULT_DEPTH_W + 1)'(TRK_RESULT_DEPTH));

  // containment: nothing of a fenced port enters a queue, except the completions it had
  // received before the fence, and nothing is queued toward an unavailable port
  no_arrival_while_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) fenced_q |-> ing_cbuf_arrival_valid == '0);

  no_cell_write_while_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) fenced_q && $past(
      fenced_q
  ) && $past(
      fenced_q, 2
  ) |-> ing_cbuf_cell_wr_valid == '0);

  only_discards_while_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) fenced_q && $past(
      fenced_q
  ) && $past(
      fenced_q, 2
  ) && rx_hq_push_valid[0] |-> rx_hq_push_discard && !rx_hq_push_valid[1]);

  no_enqueue_while_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage4_advance && (stage4_discard || (fenced_q && stage4_route != ROUTE_CPL)) |->
      !decide_enq);

  no_request_while_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage4_advance && blocked_q && stage4_route != ROUTE_CPL &&
      tlp_class(
      stage4_type
  ) == CLS_NP |-> !decide_enq);

  lookup_idle_held_while_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_lookup_idle && fenced_q |=> ing_trk_lookup_idle);

  lookup_idle_without_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_trk_lookup_idle && fenced_q |-> cpl_unsent_q == '0 && !ing_trk_lookup_valid);

  // completions waiting for their lookup
  cpl_unsent_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_unsent_q <= hq_occupancy);

  cpl_unsent_counts_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_lookup_valid |-> cpl_unsent_q != '0);

  nothing_toward_unavailable :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage4_advance && decide_enq && decide_local_kind == LOCAL_NONE |-> !unavail_q[decide_dest]);

  error_has_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_regs_err_valid |-> ing_regs_err_code != ERR_NONE);

endmodule

bind kntb_ingress kntb_ingress_checker u_ingress_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cbuf_ing_cell_alloc_valid(cbuf_ing_cell_alloc_valid),
    .ing_cbuf_cell_wr_valid   (ing_cbuf_cell_wr_valid),
    .ing_cbuf_arrival_valid   (ing_cbuf_arrival_valid),
    .ing_cbuf_enq_valid       (ing_cbuf_enq_valid),
    .cbuf_ing_enq_ready       (cbuf_ing_enq_ready),
    .ing_cbuf_enq_op          (ing_cbuf_enq_op),
    .ing_cbuf_enq_desc        (ing_cbuf_enq_desc),
    .ing_cbuf_enq_dest        (ing_cbuf_enq_dest),
    .ing_cbuf_enq_class       (ing_cbuf_enq_class),
    .ing_cbuf_drop_valid      (ing_cbuf_drop_valid),
    .cbuf_ing_drop_ready      (cbuf_ing_drop_ready),
    .ing_cbuf_drop_cells_only (ing_cbuf_drop_cells_only),
    .ing_cbuf_drop_num_cells  (ing_cbuf_drop_num_cells),
    .ing_trk_lookup_valid     (ing_trk_lookup_valid),
    .trk_ing_lookup_ready     (trk_ing_lookup_ready),
    .ing_trk_lookup_hdr       (ing_trk_lookup_hdr),
    .ing_regs_err_valid       (ing_regs_err.valid),
    .ing_regs_err_code        (ing_regs_err.code),
    .rx_hq_push_valid         (rx_hq_push_valid),
    .hq_occupancy             (hq_occupancy),
    .cpl_unsent_q             (cpl_unsent_q),
    .lookup_hq_advance        (lookup_hq_advance),
    .lookup_hold              (lookup_hold),
    .regs_ing_lookup_commit   (regs_ing_lookup_commit),
    .stage4_advance           (u_lookup.stage4_advance),
    .decide_enq               (u_lookup.decide_enq),
    .decide_drop              (u_lookup.decide_drop),
    .decide_cells_only        (u_lookup.decide_cells_only),
    .trk_fifo_count           (u_lookup.trk_fifo_write - u_lookup.trk_fifo_read),
    .fenced_q                 (fenced_q),
    .ing_trk_lookup_idle      (ing_trk_lookup_idle),
    .unavail_q                (unavail_q),
    .blocked_q                (blocked_q),
    .rx_hq_push_discard       (rx_hq_push_entry[0].discard),
    .stage4_route             (u_lookup.stage4.base.base.route),
    .stage4_discard           (u_lookup.stage4.base.base.entry.discard),
    .stage4_type              (u_lookup.stage4.base.base.entry.hdr.tlp_type),
    .decide_dest              (u_lookup.decide_dest),
    .decide_local_kind        (u_lookup.decide_desc.local_kind)
);

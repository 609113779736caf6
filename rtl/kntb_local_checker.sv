// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_local_checker
  import kntb_pkg::*;
  import kntb_local_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic local_cbuf_pop_valid,
    input logic pop_issue,
    input logic credit_q,
    input logic [$clog2(CBUF_POP_SLOTS+1)-1:0] slots_q,
    input logic desc_valid_q,
    input logic free_fire,
    input logic local_cbuf_free_valid,
    input logic local_regs_req_valid,
    input logic regs_local_req_credit,
    input kntb_bar0_req_t local_regs_req,
    input logic regs_local_rsp_valid,
    input logic local_egr_valid,
    input kntb_internal_tlp_t local_egr_tlp,
    input logic egr_local_pop,
    input logic out_head_mark,
    input logic head_hit,
    input logic out_push,
    input logic build_push,
    input logic out_slot_busy,
    input logic [LOCAL_INFLIGHT_W-1:0] inflight_q,
    input logic fenced_q,
    input logic block_drop_q,
    input logic regs_send,
    input logic out_head_valid,
    input logic offer_unmet,
    input logic offer_stand_in_q,
    input logic stand_in_ready,
    input logic out_unmet,
    input logic msix_local_waiting,
    input logic own_fence_purge,
    input logic [NUM_PORTS-1:0] local_ctn_purge_done,
    input logic built_stand_in,
    input kntb_port_t built_stand_in_port,
    input kntb_seq_t [NUM_PORTS-1:0] built_stamp,
    input kntb_seq_t [NUM_PORTS-1:0] ing_local_posted_enq_seq,
    input kntb_seq_t [NUM_PORTS-1:0] egr_local_retired_seq
);

  // pops sent and not yet answered, reads sent and not yet answered
  int returns_owed_q;
  int reads_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returns_owed_q <= 0;
      reads_owed_q   <= 0;
    end else begin
      returns_owed_q <= returns_owed_q + int'(pop_issue) - int'(desc_valid_q);
      reads_owed_q <= reads_owed_q +
          int'(local_regs_req_valid && !local_regs_req.write) -
          int'(regs_local_rsp_valid);
    end
  end

  a_inflight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(inflight_q) <= int'(LOCAL_INFLIGHT));

  a_no_pop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_issue |-> int'(inflight_q) < int'(LOCAL_INFLIGHT));

  a_pop_registered :
  assert property (@(posedge clk) disable iff (!rst_n) pop_issue |=> local_cbuf_pop_valid);

  // pop slots at the buffer
  a_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(slots_q) <= CBUF_POP_SLOTS);

  a_slots_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_q |-> int'(slots_q) < CBUF_POP_SLOTS);

  a_pop_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pop_issue |-> slots_q != '0 || credit_q);

  a_return_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid_q |-> returns_owed_q > 0);

  a_response_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) regs_local_rsp_valid |-> reads_owed_q > 0);

  a_free_was_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_fire |-> inflight_q != '0);

  a_free_registered :
  assert property (@(posedge clk) disable iff (!rst_n) free_fire |=> local_cbuf_free_valid);

  // register requests sent and not yet given back by the register file
  int regs_slots_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_slots_used_q <= 0;
    end else begin
      regs_slots_used_q <= regs_slots_used_q + int'(local_regs_req_valid) - int'(regs_local_req_credit);
    end
  end

  a_regs_slots_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_slots_used_q >= 0 && regs_slots_used_q <= int'(REGS_BAR0_SLOTS));

  // handshakes

  // an offer is withdrawn or changed only while its stamp keeps the egress from taking it
  a_internal_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_egr_valid && !egr_local_pop && !offer_unmet |=> fenced_q || block_drop_q ||
      local_egr_valid && ($stable(
      local_egr_tlp
  ) || $rose(
      out_head_mark
  )));

  // a stand-in completer abort whose writes have left is not held behind an unmet completion
  a_stand_in_passes_unmet :
  assert property (@(posedge clk) disable iff (!rst_n)
      stand_in_ready && out_unmet && !fenced_q && !block_drop_q |=> offer_stand_in_q);

  // the egress holds every other completion while an interrupt write waits, but not a stand-in CA
  a_stand_in_passes_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n)
      stand_in_ready && msix_local_waiting && !fenced_q && !block_drop_q |=> offer_stand_in_q);

  // own port fenced
  a_fenced_nothing_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fenced_q |-> !local_egr_valid);

  // own port blocked
  a_blocked_nothing_offered :
  assert property (@(posedge clk) disable iff (!rst_n) block_drop_q |-> !local_egr_valid);

  a_fenced_no_register_access :
  assert property (@(posedge clk) disable iff (!rst_n) fenced_q |-> !regs_send);

  // a fence purge of the own port is answered with nothing left in flight
  logic own_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_wait_q <= 1'b0;
    end else if (own_fence_purge) begin
      own_wait_q <= 1'b1;
    end else if (local_ctn_purge_done[PORT]) begin
      own_wait_q <= 1'b0;
    end
  end

  a_own_purge_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_wait_q && local_ctn_purge_done[PORT] |-> inflight_q == '0 && !out_head_valid);

  // a completion is marked only while its stamp keeps the egress from taking it
  a_no_pop_when_marked :
  assert property (@(posedge clk) disable iff (!rst_n) egr_local_pop |-> !head_hit);

  a_out_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !out_slot_busy);

  a_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) egr_local_pop |-> local_egr_valid);

  // build stamps
  logic stand_in_ordered;
  logic stamp_all_peers;

  always_comb begin
    stand_in_ordered = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == int'(built_stand_in_port)) begin
        stand_in_ordered &= built_stamp[port] == ing_local_posted_enq_seq[port];
      end else if (port != PORT) begin
        stand_in_ordered &= !stamp_unmet(built_stamp[port], egr_local_retired_seq[port],
                                         ing_local_posted_enq_seq[port]);
      end
    end
    stamp_all_peers = built_stamp == ing_local_posted_enq_seq;
  end

  // a completer abort in place of peer x waits for the posted writes of x alone
  a_stand_in_follows_its_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_push && built_stand_in |-> stand_in_ordered && built_stand_in_port != PORT_W'(PORT));

  a_built_follows_every_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_push && !built_stand_in |-> stamp_all_peers);

endmodule

bind kntb_local kntb_local_checker #(
    .PORT(PORT)
) u_local_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .local_cbuf_pop_valid      (local_cbuf_pop_valid),
    .pop_issue                 (pop_issue),
    .credit_q                  (credit_q),
    .slots_q                   (slots_q),
    .desc_valid_q              (desc_valid_q),
    .free_fire                 (free_fire),
    .local_cbuf_free_valid     (local_cbuf_free_valid),
    .local_regs_req_valid      (local_regs_req_valid),
    .regs_local_req_credit     (regs_local_req_credit),
    .local_regs_req            (local_regs_req),
    .regs_local_rsp_valid      (regs_local_rsp_valid),
    .local_egr_valid           (local_egr_valid),
    .local_egr_tlp             (local_egr_tlp),
    .egr_local_pop             (egr_local_pop),
    .out_head_mark             (out_head_mark),
    .head_hit                  (entry_hit[out_rd_ptr_q] && !offer_stand_in_q),
    .out_push                  (out_push),
    .build_push                (pending_pop),
    .out_slot_busy             (out_valid_q[out_wr_ptr_q]),
    .inflight_q                (inflight_q),
    .fenced_q                  (fenced_q),
    .block_drop_q              (block_drop_q),
    .regs_send                 (regs_send),
    .out_head_valid            (out_head_valid || stand_in_valid),
    .offer_unmet               (offer_unmet),
    .offer_stand_in_q          (offer_stand_in_q),
    .stand_in_ready            (stand_in_valid && !stand_in_unmet),
    .out_unmet                 (out_unmet),
    .msix_local_waiting        (msix_local_waiting),
    .own_fence_purge           (own_fence_purge),
    .local_ctn_purge_done      (local_ctn_purge_done),
    .built_stand_in            (pending_head.cpl.stand_in),
    .built_stand_in_port       (pending_head.cpl.stand_in_port),
    .built_stamp               (built_stamp),
    .ing_local_posted_enq_seq  (ing_local_posted_enq_seq),
    .egr_local_retired_seq     (egr_local_retired_seq)
);

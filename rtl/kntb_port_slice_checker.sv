// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_port_slice_checker
  import kntb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic trk_op_head,
    input kntb_trk_action_e trk_head_action,
    input logic trk_op_skip,
    input logic cbuf_ing_synth_ready
);

  // The tracker emits an error completion only with room for it in the buffer, so a built
  // completion at the head of the ingress' operation stream always finds a descriptor.
  a_synth_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_op_head && trk_head_action == TRK_DO_SYNTH && !trk_op_skip |-> cbuf_ing_synth_ready);

endmodule

bind kntb_port_slice kntb_port_slice_checker u_slice_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .trk_op_head         (u_ingress.u_lookup.trk_op_head),
    .trk_head_action     (u_ingress.u_lookup.trk_head.action),
    .trk_op_skip         (u_ingress.u_lookup.trk_op_skip),
    .cbuf_ing_synth_ready(cbuf_ing_synth_ready)
);

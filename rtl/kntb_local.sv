module kntb_local
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input kntb_port_cfg_t ctl_local_port_cfg,

  // local queue of the own buffer
  input logic [NUM_CLASSES-1:0] cbuf_local_voq_nonempty,
  output logic local_cbuf_desc_rd_req,
  output kntb_class_e local_cbuf_desc_rd_class,
  input logic cbuf_local_desc_rd_gnt,
  input logic cbuf_local_desc_valid,
  input kntb_desc_idx_t cbuf_local_desc_idx,
  input kntb_desc_t cbuf_local_desc,
  output logic local_cbuf_desc_free_valid,
  output kntb_desc_idx_t local_cbuf_desc_free_idx,

  // posted enqueue counts of every source toward this port
  input kntb_seq_t [NUM_PORTS-1:0] ing_local_posted_enq_seq,

  // register file
  output logic local_regs_req_valid,
  input logic regs_local_req_ready,
  output kntb_bar0_req_t local_regs_req,
  input logic regs_local_rsp_valid,
  input kntb_bar0_rsp_t regs_local_rsp,

  // internal source toward the egress of this port
  output logic local_egr_valid,
  output kntb_internal_tlp_t local_egr_tlp,
  input logic egr_local_pop
);
endmodule

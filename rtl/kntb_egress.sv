module kntb_egress
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input kntb_port_cfg_t ctl_egr_port_cfg,
  input kntb_cfg_t regs_egr_cfg,

  // source buffers, indexed by source port; the own-port entries are unused
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
  output logic [NUM_PORTS-1:0] egr_cbuf_desc_rd_req,
  output kntb_class_e [NUM_PORTS-1:0] egr_cbuf_desc_rd_class,
  input logic [NUM_PORTS-1:0] cbuf_egr_desc_rd_gnt,
  input logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
  input kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class,
  input kntb_desc_idx_t [NUM_PORTS-1:0] cbuf_egr_desc_idx,
  input kntb_desc_t [NUM_PORTS-1:0] cbuf_egr_desc,
  output logic [NUM_PORTS-1:0] egr_cbuf_cell_rd_req,
  output kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_cell_rd_ptr,
  output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_cell_rd_tag,
  input logic [NUM_PORTS-1:0] cbuf_egr_cell_rd_gnt,
  input logic [NUM_PORTS-1:0] cbuf_egr_cell_valid,
  input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_cell_tag,
  input kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_cell_data,
  input logic [NUM_PORTS-1:0] cbuf_egr_cell_uncorrectable,
  output logic [NUM_PORTS-1:0] egr_cbuf_desc_free_valid,
  output kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_desc_free_idx,

  // posted enqueue counts of every source toward this port
  input kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq,

  // internal source
  input logic local_egr_valid,
  input kntb_internal_tlp_t local_egr_tlp,
  output logic egr_local_pop,

  // tracker
  input logic [NUM_PORTS-1:0] trk_egr_avail,
  input kntb_trk_tag_t trk_egr_free_tag,
  output logic egr_trk_alloc_valid,
  output kntb_trk_entry_t egr_trk_alloc_entry,

  // controller transmit
  output logic ntb_ctl_tx_valid,
  output kntb_beat_t ntb_ctl_tx_data,
  output logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  output kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
  input logic ctl_ntb_tx_ready,
  input kntb_credit_inc_t [NUM_CLASSES-1:0] ctl_ntb_tx_credit,
  input kntb_credit_infinite_t [NUM_CLASSES-1:0] ctl_ntb_tx_credit_infinite,

  output kntb_err_event_t egr_regs_err
);
endmodule

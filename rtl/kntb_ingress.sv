module kntb_ingress
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,

  // controller receive
  input logic ctl_ntb_rx_valid,
  input kntb_beat_t ctl_ntb_rx_data,
  input logic [NUM_SLOTS-1:0] ctl_ntb_rx_sop,
  input kntb_tlp_hdr_t [NUM_SLOTS-1:0] ctl_ntb_rx_hdr,
  input kntb_bar_hit_t [NUM_SLOTS-1:0] ctl_ntb_rx_bar_hit,

  // configuration
  input kntb_port_cfg_t [NUM_PORTS-1:0] ctl_ing_port_cfg,
  input kntb_cfg_t regs_ing_cfg,
  input kntb_fw_entry_t [FW_ENTRIES-1:0] regs_ing_fw_table,
  input kntb_table_wr_t regs_ing_seg_wr,
  input logic regs_ing_seg_rd_req,
  input logic [SEG_W-1:0] regs_ing_seg_rd_index,
  output logic ing_regs_seg_rd_valid,
  output logic [63:0] ing_regs_seg_rd_data,
  input logic regs_ing_lookup_commit,

  // cell buffer
  input kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr,
  input logic [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_valid,
  output logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
  output kntb_beat_t [NUM_SLOTS-1:0] ing_cbuf_cell_wr_data,
  output logic [NUM_SLOTS-1:0] ing_cbuf_arrival_valid,
  output kntb_class_e [NUM_SLOTS-1:0] ing_cbuf_arrival_class,
  output logic [NUM_SLOTS-1:0][7:0] ing_cbuf_arrival_data_credits,
  output logic ing_cbuf_enq_valid,
  input logic cbuf_ing_enq_ready,
  output kntb_port_t ing_cbuf_enq_dest,
  output kntb_class_e ing_cbuf_enq_class,
  output kntb_desc_t ing_cbuf_enq_desc,
  output logic ing_cbuf_drop_valid,
  input logic cbuf_ing_drop_ready,
  output logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells,
  output logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
  output logic ing_cbuf_drop_cells_only,

  // tracker of the same port
  output logic ing_trk_lookup_valid,
  input logic trk_ing_lookup_ready,
  output kntb_tlp_hdr_t ing_trk_lookup_hdr,
  input logic trk_ing_result_valid,
  input kntb_trk_result_t trk_ing_result,

  // ordering and errors
  output kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq,
  output kntb_err_event_t ing_regs_err
);
endmodule

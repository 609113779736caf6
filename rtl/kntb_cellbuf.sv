module kntb_cellbuf
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input kntb_cfg_t regs_cbuf_cfg,

  // ingress
  output kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr,
  output logic [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_valid,
  input logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
  input kntb_beat_t [NUM_SLOTS-1:0] ing_cbuf_cell_wr_data,
  input logic [NUM_SLOTS-1:0] ing_cbuf_arrival_valid,
  input kntb_class_e [NUM_SLOTS-1:0] ing_cbuf_arrival_class,
  input logic [NUM_SLOTS-1:0][7:0] ing_cbuf_arrival_data_credits,
  input logic ing_cbuf_enq_valid,
  output logic cbuf_ing_enq_ready,
  input kntb_port_t ing_cbuf_enq_dest,
  input kntb_class_e ing_cbuf_enq_class,
  input kntb_desc_t ing_cbuf_enq_desc,
  input logic ing_cbuf_drop_valid,
  output logic cbuf_ing_drop_ready,
  input logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells,
  input logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
  input logic ing_cbuf_drop_cells_only,

  // clients, one per destination port; the own-port client is the local unit
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
  input logic [NUM_PORTS-1:0] egr_cbuf_desc_rd_req,
  input kntb_class_e [NUM_PORTS-1:0] egr_cbuf_desc_rd_class,
  output logic [NUM_PORTS-1:0] cbuf_egr_desc_rd_gnt,
  output logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
  output kntb_class_e cbuf_egr_desc_class,
  output kntb_desc_idx_t cbuf_egr_desc_idx,
  output kntb_desc_t cbuf_egr_desc,
  input logic [NUM_PORTS-1:0] egr_cbuf_cell_rd_req,
  input kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_cell_rd_ptr,
  input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_cell_rd_tag,
  output logic [NUM_PORTS-1:0] cbuf_egr_cell_rd_gnt,
  output logic [NUM_PORTS-1:0] cbuf_egr_cell_valid,
  output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_cell_tag,
  output kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_cell_data,
  output logic [NUM_PORTS-1:0] cbuf_egr_cell_uncorrectable,
  input logic [NUM_PORTS-1:0] egr_cbuf_desc_free_valid,
  input kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_desc_free_idx,

  // receive credits and errors
  output kntb_credit_inc_t [NUM_CLASSES-1:0] ntb_ctl_rx_credit,
  output kntb_err_event_t cbuf_regs_err
);
endmodule

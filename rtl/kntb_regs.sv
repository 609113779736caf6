module kntb_regs
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // management
  input logic mgmt_ntb_awvalid,
  output logic ntb_mgmt_awready,
  input logic [AXIL_ADDR_W-1:0] mgmt_ntb_awaddr,
  input logic [2:0] mgmt_ntb_awprot,
  input logic mgmt_ntb_wvalid,
  output logic ntb_mgmt_wready,
  input logic [AXIL_DATA_W-1:0] mgmt_ntb_wdata,
  input logic [AXIL_DATA_W/8-1:0] mgmt_ntb_wstrb,
  output logic ntb_mgmt_bvalid,
  input logic mgmt_ntb_bready,
  output logic [1:0] ntb_mgmt_bresp,
  input logic mgmt_ntb_arvalid,
  output logic ntb_mgmt_arready,
  input logic [AXIL_ADDR_W-1:0] mgmt_ntb_araddr,
  input logic [2:0] mgmt_ntb_arprot,
  output logic ntb_mgmt_rvalid,
  input logic mgmt_ntb_rready,
  output logic [AXIL_DATA_W-1:0] ntb_mgmt_rdata,
  output logic [1:0] ntb_mgmt_rresp,
  output logic ntb_mgmt_irq,

  // programmed state
  output kntb_cfg_t regs_cfg,
  output kntb_fw_entry_t [NUM_PORTS-1:0][FW_ENTRIES-1:0] regs_ing_fw_table,
  output kntb_table_wr_t [NUM_PORTS-1:0] regs_ing_seg_wr,
  output logic [NUM_PORTS-1:0] regs_ing_seg_rd_req,
  output logic [NUM_PORTS-1:0][SEG_W-1:0] regs_ing_seg_rd_index,
  input logic [NUM_PORTS-1:0] ing_regs_seg_rd_valid,
  input logic [NUM_PORTS-1:0][63:0] ing_regs_seg_rd_data,
  output logic [NUM_PORTS-1:0] regs_ing_lookup_commit,

  // bar0 queues
  input logic [NUM_PORTS-1:0] local_regs_req_valid,
  output logic [NUM_PORTS-1:0] regs_local_req_ready,
  input kntb_bar0_req_t [NUM_PORTS-1:0] local_regs_req,
  output logic [NUM_PORTS-1:0] regs_local_rsp_valid,
  output kntb_bar0_rsp_t [NUM_PORTS-1:0] regs_local_rsp,

  // error events
  input kntb_err_event_t [NUM_PORTS-1:0] ing_regs_err,
  input kntb_err_event_t [NUM_PORTS-1:0] cbuf_regs_err,
  input kntb_err_event_t [NUM_PORTS-1:0] egr_regs_err,
  input kntb_err_event_t [NUM_PORTS-1:0] trk_regs_err
);
endmodule

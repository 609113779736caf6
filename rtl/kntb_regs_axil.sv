module kntb_regs_axil
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // management port
  input logic mgmt_ntb_awvalid,
  output logic ntb_mgmt_awready,
  input logic [AXIL_ADDR_W-1:0] mgmt_ntb_awaddr,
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
  output logic ntb_mgmt_rvalid,
  input logic mgmt_ntb_rready,
  output logic [AXIL_DATA_W-1:0] ntb_mgmt_rdata,
  output logic [1:0] ntb_mgmt_rresp,

  // register engine
  output logic axil_engine_req_valid,
  output logic axil_engine_req_write,
  output logic [AXIL_ADDR_W-1:0] axil_engine_req_addr,
  output logic [AXIL_DATA_W-1:0] axil_engine_req_wdata,
  output logic [AXIL_DATA_W/8-1:0] axil_engine_req_wstrb,
  input logic engine_axil_req_grant,
  input logic engine_axil_done_valid,
  input logic engine_axil_done_write,
  input logic engine_axil_done_error,
  input logic [AXIL_DATA_W-1:0] engine_axil_done_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic running_q;
  logic aw_full_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_full_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [AXIL_DATA_W/8-1:0] w_strb_q;
  logic write_issued_q;
  logic ar_full_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic read_issued_q;
  logic prefer_read_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [AXIL_DATA_W-1:0] rdata_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;
  logic write_pending;
  logic read_pending;
  logic write_grant;
  logic read_grant;
  logic write_done;
  logic read_done;

  // ready only once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (!running_q) begin
      running_q <= 1'b1;
    end
  end

  assign ntb_mgmt_awready = running_q && !aw_full_q;
  assign ntb_mgmt_wready = running_q && !w_full_q;
  assign ntb_mgmt_arready = running_q && !ar_full_q;

  assign aw_take = mgmt_ntb_awvalid && ntb_mgmt_awready;
  assign w_take = mgmt_ntb_wvalid && ntb_mgmt_wready;
  assign ar_take = mgmt_ntb_arvalid && ntb_mgmt_arready;
  assign b_take = bvalid_q && mgmt_ntb_bready;
  assign r_take = rvalid_q && mgmt_ntb_rready;

  // one write and one read in flight
  assign write_pending = aw_full_q && w_full_q && !write_issued_q;
  assign read_pending = ar_full_q && !read_issued_q;

  assign axil_engine_req_valid = write_pending || read_pending;
  assign axil_engine_req_write = write_pending && (!read_pending || !prefer_read_q);
  assign axil_engine_req_addr = axil_engine_req_write ? aw_addr_q : ar_addr_q;
  assign axil_engine_req_wdata = w_data_q;
  assign axil_engine_req_wstrb = w_strb_q;

  assign write_grant = engine_axil_req_grant && axil_engine_req_write;
  assign read_grant = engine_axil_req_grant && !axil_engine_req_write;
  assign write_done = engine_axil_done_valid && engine_axil_done_write;
  assign read_done = engine_axil_done_valid && !engine_axil_done_write;

  // write channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
    end else if (aw_take || b_take) begin
      aw_full_q <= aw_take;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= mgmt_ntb_awaddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_full_q <= 1'b0;
    end else if (w_take || b_take) begin
      w_full_q <= w_take;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      w_data_q <= mgmt_ntb_wdata;
      w_strb_q <= mgmt_ntb_wstrb;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_issued_q <= 1'b0;
    end else if (write_grant || b_take) begin
      write_issued_q <= write_grant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
    end else if (write_done || b_take) begin
      bvalid_q <= write_done;
      bresp_q  <= engine_axil_done_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // read channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
    end else if (ar_take || r_take) begin
      ar_full_q <= ar_take;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_addr_q <= mgmt_ntb_araddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q <= 1'b0;
    end else if (read_grant || r_take) begin
      read_issued_q <= read_grant;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rresp_q  <= RESP_OKAY;
      rdata_q  <= '0;
    end else if (read_done || r_take) begin
      rvalid_q <= read_done;
      rresp_q  <= engine_axil_done_error ? RESP_SLVERR : RESP_OKAY;
      rdata_q  <= read_done ? engine_axil_done_data : '0;
    end
  end

  // alternate when both wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_read_q <= 1'b0;
    end else if (engine_axil_req_grant) begin
      prefer_read_q <= axil_engine_req_write;
    end
  end

  assign ntb_mgmt_bvalid = bvalid_q;
  assign ntb_mgmt_bresp  = bresp_q;
  assign ntb_mgmt_rvalid = rvalid_q;
  assign ntb_mgmt_rresp  = rresp_q;
  assign ntb_mgmt_rdata  = rdata_q;

endmodule

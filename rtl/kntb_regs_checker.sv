module kntb_regs_checker
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic mgmt_ntb_awvalid,
  input logic ntb_mgmt_awready,
  input logic mgmt_ntb_wvalid,
  input logic ntb_mgmt_wready,
  input logic ntb_mgmt_bvalid,
  input logic mgmt_ntb_bready,
  input logic [1:0] ntb_mgmt_bresp,
  input logic mgmt_ntb_arvalid,
  input logic ntb_mgmt_arready,
  input logic ntb_mgmt_rvalid,
  input logic mgmt_ntb_rready,
  input logic [AXIL_DATA_W-1:0] ntb_mgmt_rdata,
  input logic [1:0] ntb_mgmt_rresp,
  input kntb_table_wr_t [NUM_PORTS-1:0] regs_ing_seg_wr,
  input logic [NUM_PORTS-1:0] regs_ing_seg_rd_req,
  input logic [NUM_PORTS-1:0] ing_regs_seg_rd_valid,
  input logic [NUM_PORTS-1:0] regs_ing_lookup_commit,
  input logic [NUM_PORTS-1:0] local_regs_req_valid,
  input logic [NUM_PORTS-1:0] regs_local_req_credit,
  input kntb_bar0_req_t [NUM_PORTS-1:0] local_regs_req,
  input logic [NUM_PORTS-1:0] regs_local_rsp_valid
);

  localparam int unsigned COUNT_W = 8;

  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  logic seg_rd_open_q;
  logic [NUM_PORTS-1:0][COUNT_W-1:0] bar0_reads_open_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;
  logic [NUM_PORTS-1:0] seg_wr_valid;

  assign aw_take = mgmt_ntb_awvalid && ntb_mgmt_awready;
  assign w_take  = mgmt_ntb_wvalid && ntb_mgmt_wready;
  assign ar_take = mgmt_ntb_arvalid && ntb_mgmt_arready;
  assign b_take  = ntb_mgmt_bvalid && mgmt_ntb_bready;
  assign r_take  = ntb_mgmt_rvalid && mgmt_ntb_rready;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      seg_wr_valid[port] = regs_ing_seg_wr[port].valid;
    end
  end

  // transfers in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q <= '0;
      ar_open_q <= '0;
      seg_rd_open_q <= 1'b0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_take) - 2'(b_take);
      w_open_q <= w_open_q + 2'(w_take) - 2'(b_take);
      ar_open_q <= ar_open_q + 2'(ar_take) - 2'(r_take);
      seg_rd_open_q <= (seg_rd_open_q || regs_ing_seg_rd_req != '0) && ing_regs_seg_rd_valid == '0;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bar0_reads_open
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bar0_reads_open_q[port] <= '0;
      end else begin
        bar0_reads_open_q[port] <= bar0_reads_open_q[port]
            + COUNT_W'(local_regs_req_valid[port] && !local_regs_req[port].write)
            - COUNT_W'(regs_local_rsp_valid[port]);
      end
    end
  end

  // ready low in reset, from the second edge of reset on, because flops that start from random
  // values without a falling reset edge are cleared by the first one
  // the property samples rst_n on the clock on purpose, which the flops never do
  // verilator lint_off SYNCASYNCNET
  a_ready_low_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !ntb_mgmt_awready && !ntb_mgmt_wready && !ntb_mgmt_arready
                   && regs_local_req_credit == '0);
  // verilator lint_on SYNCASYNCNET

  // responses held until taken
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ntb_mgmt_bvalid && !mgmt_ntb_bready |=> ntb_mgmt_bvalid && $stable(
      ntb_mgmt_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ntb_mgmt_rvalid && !mgmt_ntb_rready |=> ntb_mgmt_rvalid && $stable(
      ntb_mgmt_rdata
  ) && $stable(
      ntb_mgmt_rresp
  ));

  // one write and one read outstanding
  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open_q <= 2'd1);
  a_one_w :
  assert property (@(posedge clk) disable iff (!rst_n) w_open_q <= 2'd1);
  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open_q <= 2'd1);
  a_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n) ntb_mgmt_bvalid |-> aw_open_q == 2'd1 && w_open_q == 2'd1);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ntb_mgmt_rvalid |-> ar_open_q == 2'd1);

  // bar0 reads answered once, in order
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_rsp_only_for_read :
    assert property (@(posedge clk) disable iff (!rst_n)
                     regs_local_rsp_valid[port] |-> bar0_reads_open_q[port] != '0);
  end

  // bar0 requests within the slots, and one register access per cycle
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slots
    int slots_used_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slots_used_q <= 0;
      end else begin
        slots_used_q <= slots_used_q + int'(local_regs_req_valid[port])
            - int'(regs_local_req_credit[port]);
      end
    end

    a_slots_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slots_used_q >= 0 && slots_used_q <= int'(REGS_BAR0_SLOTS));
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(regs_local_req_credit));
  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(regs_ing_lookup_commit));
  a_one_seg_wr :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seg_wr_valid));

  // segment read back one at a time
  a_one_seg_rd :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      regs_ing_seg_rd_req
  ) && !(seg_rd_open_q && regs_ing_seg_rd_req != '0));

endmodule

bind kntb_regs kntb_regs_checker u_regs_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .mgmt_ntb_awvalid      (mgmt_ntb_awvalid),
  .ntb_mgmt_awready      (ntb_mgmt_awready),
  .mgmt_ntb_wvalid       (mgmt_ntb_wvalid),
  .ntb_mgmt_wready       (ntb_mgmt_wready),
  .ntb_mgmt_bvalid       (ntb_mgmt_bvalid),
  .mgmt_ntb_bready       (mgmt_ntb_bready),
  .ntb_mgmt_bresp        (ntb_mgmt_bresp),
  .mgmt_ntb_arvalid      (mgmt_ntb_arvalid),
  .ntb_mgmt_arready      (ntb_mgmt_arready),
  .ntb_mgmt_rvalid       (ntb_mgmt_rvalid),
  .mgmt_ntb_rready       (mgmt_ntb_rready),
  .ntb_mgmt_rdata        (ntb_mgmt_rdata),
  .ntb_mgmt_rresp        (ntb_mgmt_rresp),
  .regs_ing_seg_wr       (regs_ing_seg_wr),
  .regs_ing_seg_rd_req   (regs_ing_seg_rd_req),
  .ing_regs_seg_rd_valid (ing_regs_seg_rd_valid),
  .regs_ing_lookup_commit(regs_ing_lookup_commit),
  .local_regs_req_valid  (local_regs_req_valid),
  .regs_local_req_credit (regs_local_req_credit),
  .local_regs_req        (local_regs_req),
  .regs_local_rsp_valid  (regs_local_rsp_valid)
);

module kntb_local
  import kntb_pkg::*;
  import kntb_local_pkg::*;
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
    output kntb_bar0_req_t local_regs_req,
    input logic regs_local_req_credit,
    input logic regs_local_rsp_valid,
    input kntb_bar0_rsp_t regs_local_rsp,

    // internal source toward the egress of this port
    output logic local_egr_valid,
    output kntb_internal_tlp_t local_egr_tlp,
    input logic egr_local_pop
);

  localparam int unsigned REQ_W = $bits(kntb_local_req_t);
  localparam int unsigned PENDING_W = $bits(kntb_local_pending_t);
  localparam int unsigned RSP_W = $bits(kntb_bar0_rsp_t);
  localparam int unsigned OUT_W = $bits(kntb_local_out_t);
  localparam int unsigned IDX_W = $bits(kntb_desc_idx_t);

  typedef logic [LOCAL_INFLIGHT_W-1:0] inflight_t;

  if (PORT >= NUM_PORTS) begin : g_port_check
    $error("kntb_local: PORT %0d out of range", PORT);
  end

  // Every descriptor counts as in flight from its grant until its free leaves this unit. With
  // that count capped at the depth of every queue below, no queue can overflow, including the
  // response queue, which has no ready.
  logic active_q;
  inflight_t inflight_q;
  logic pop_grant;
  logic free_fire;

  assign local_cbuf_desc_rd_req = active_q && cbuf_local_voq_nonempty[LOCAL_QUEUE_CLASS] &&
      inflight_q < inflight_t'(LOCAL_INFLIGHT);
  assign local_cbuf_desc_rd_class = LOCAL_QUEUE_CLASS;
  assign pop_grant = local_cbuf_desc_rd_req && cbuf_local_desc_rd_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      inflight_q <= '0;
    end else begin
      active_q <= 1'b1;
      if (pop_grant && !free_fire) begin
        inflight_q <= inflight_q + 1'b1;
      end else if (free_fire && !pop_grant) begin
        inflight_q <= inflight_q - 1'b1;
      end
    end
  end

  // descriptor decode
  kntb_local_req_t return_req;
  logic memory_read;

  assign memory_read = cbuf_local_desc.tlp_type inside {TLP_MRD, TLP_MRDLK};

  always_comb begin
    return_req.desc_idx = cbuf_local_desc_idx;
    return_req.kind = cbuf_local_desc.local_kind;

    return_req.bar0.write = cbuf_local_desc.tlp_type == TLP_MWR;
    return_req.bar0.offset = cbuf_local_desc.addr[BAR0_LOG2-1:2];
    return_req.bar0.two_dw = cbuf_local_desc.length == LEN_W'(2);
    return_req.bar0.first_be = cbuf_local_desc.first_be;
    return_req.bar0.last_be = cbuf_local_desc.last_be;
    return_req.bar0.data = 64'(cbuf_local_desc.cells);

    return_req.cpl.requester_id = cbuf_local_desc.requester_id;
    return_req.cpl.tag = cbuf_local_desc.tag;
    return_req.cpl.length = cbuf_local_desc.length;
    return_req.cpl.attr = cbuf_local_desc.attr;
    return_req.cpl.tc = cbuf_local_desc.tc;
    return_req.cpl.status = cbuf_local_desc.local_kind == LOCAL_REJECT_CA ? CPL_CA : CPL_UR;

    // non-memory requests complete with byte count 4 at lower address 0
    if (memory_read) begin
      return_req.cpl.byte_count = read_byte_count(cbuf_local_desc.length, cbuf_local_desc.first_be,
                                                  cbuf_local_desc.last_be);
      return_req.cpl.lower_addr = {
        cbuf_local_desc.addr[LA_W-1:2], first_byte_offset(cbuf_local_desc.first_be)
      };
    end else begin
      return_req.cpl.byte_count = BC_W'(4);
      return_req.cpl.lower_addr = '0;
    end
  end

  // request queue
  logic req_head_valid;
  kntb_local_req_t req_head;
  logic req_pop;
  logic req_is_bar0;

  kntb_local_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(LOCAL_INFLIGHT)
  ) u_req_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cbuf_local_desc_valid),
      .push_data (return_req),
      .pop       (req_pop),
      .head_valid(req_head_valid),
      .head_data (req_head)
  );

  // register access, sent from a flop while the register file has a free slot for it
  localparam int unsigned REGS_SLOT_CNT_W = $clog2(REGS_BAR0_SLOTS + 1);

  logic [REGS_SLOT_CNT_W-1:0] regs_slots_q;
  logic regs_send;
  logic regs_req_valid_q;
  kntb_bar0_req_t regs_req_q;

  assign req_is_bar0 = req_head.kind == LOCAL_BAR0;
  assign regs_send = req_head_valid && req_is_bar0 && regs_slots_q != '0;
  assign req_pop = req_head_valid && (!req_is_bar0 || regs_send);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_slots_q <= REGS_SLOT_CNT_W'(REGS_BAR0_SLOTS);
    end else if (regs_send != regs_local_req_credit) begin
      regs_slots_q <= regs_send ? regs_slots_q - 1'b1 : regs_slots_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_req_valid_q <= 1'b0;
      regs_req_q <= '0;
    end else begin
      regs_req_valid_q <= regs_send;
      if (regs_send) begin
        regs_req_q <= req_head.bar0;
      end
    end
  end

  assign local_regs_req_valid = regs_req_valid_q;
  assign local_regs_req = regs_req_q;

  // a bar0 write, or a descriptor of no local kind, is done once it leaves the request queue
  logic write_free_push;
  logic pending_push;
  kntb_local_pending_t pending_entry;

  assign write_free_push = req_pop && (req_is_bar0 ? req_head.bar0.write :
                                       req_head.kind == LOCAL_NONE);

  // the free is queued in the cycle the write leaves toward the register file
  logic write_free_push_q;
  kntb_desc_idx_t write_free_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_free_push_q <= 1'b0;
      write_free_idx_q  <= '0;
    end else begin
      write_free_push_q <= write_free_push;
      if (write_free_push) begin
        write_free_idx_q <= req_head.desc_idx;
      end
    end
  end
  assign pending_push = req_pop && !write_free_push;
  assign pending_entry.desc_idx = req_head.desc_idx;
  assign pending_entry.read = req_is_bar0;
  assign pending_entry.cpl = req_head.cpl;

  // completions in request order
  logic pending_head_valid;
  kntb_local_pending_t pending_head;
  logic pending_pop;
  logic rsp_head_valid;
  kntb_bar0_rsp_t rsp_head;
  logic rsp_pop;

  kntb_local_fifo #(
      .WIDTH(PENDING_W),
      .DEPTH(LOCAL_INFLIGHT)
  ) u_pending_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pending_push),
      .push_data (pending_entry),
      .pop       (pending_pop),
      .head_valid(pending_head_valid),
      .head_data (pending_head)
  );

  kntb_local_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(LOCAL_INFLIGHT)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(regs_local_rsp_valid),
      .push_data (regs_local_rsp),
      .pop       (rsp_pop),
      .head_valid(rsp_head_valid),
      .head_data (rsp_head)
  );

  assign pending_pop = pending_head_valid && (!pending_head.read || rsp_head_valid);
  assign rsp_pop = pending_pop && pending_head.read;

  // completion build
  // MSI-X writes will join here as a second writer of the internal queue, stamped the same way.
  kntb_local_out_t built;
  logic with_data;

  assign with_data = pending_head.read && !rsp_head.error;

  always_comb begin
    built.desc_idx = pending_head.desc_idx;
    built.tlp.hdr = '0;
    built.tlp.hdr.tlp_type = with_data ? TLP_CPLD : TLP_CPL;
    built.tlp.hdr.requester_id = pending_head.cpl.requester_id;
    built.tlp.hdr.tag = pending_head.cpl.tag;
    built.tlp.hdr.length = with_data ? pending_head.cpl.length : '0;
    built.tlp.hdr.attr = pending_head.cpl.attr;
    built.tlp.hdr.tc = pending_head.cpl.tc;
    built.tlp.hdr.completer_id = ctl_local_port_cfg.bdf;
    built.tlp.hdr.byte_count = pending_head.cpl.byte_count;
    built.tlp.hdr.lower_addr = pending_head.cpl.lower_addr;
    if (pending_head.read) begin
      built.tlp.hdr.cpl_status = rsp_head.error ? CPL_CA : CPL_SC;
    end else begin
      built.tlp.hdr.cpl_status = pending_head.cpl.status;
    end
    built.tlp.data  = with_data ? rsp_head.data : '0;
    built.tlp.stamp = ing_local_posted_enq_seq;
  end

  // internal queue
  logic out_head_valid;
  kntb_local_out_t out_head;

  kntb_local_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(LOCAL_INFLIGHT)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pending_pop),
      .push_data (built),
      .pop       (egr_local_pop),
      .head_valid(out_head_valid),
      .head_data (out_head)
  );

  assign local_egr_valid = out_head_valid;
  assign local_egr_tlp   = out_head.tlp;

  // descriptor frees, answered requests first
  logic answer_free_valid;
  kntb_desc_idx_t answer_free_idx;
  logic write_free_valid;
  kntb_desc_idx_t write_free_idx;

  kntb_local_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(LOCAL_INFLIGHT)
  ) u_answer_free_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(egr_local_pop),
      .push_data (out_head.desc_idx),
      .pop       (answer_free_valid),
      .head_valid(answer_free_valid),
      .head_data (answer_free_idx)
  );

  kntb_local_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(LOCAL_INFLIGHT)
  ) u_write_free_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_free_push_q),
      .push_data (write_free_idx_q),
      .pop       (write_free_valid && !answer_free_valid),
      .head_valid(write_free_valid),
      .head_data (write_free_idx)
  );

  assign free_fire = answer_free_valid || write_free_valid;
  assign local_cbuf_desc_free_valid = free_fire;
  assign local_cbuf_desc_free_idx = answer_free_valid ? answer_free_idx : write_free_idx;

  logic unused_fields;
  assign unused_fields = ^{cbuf_local_voq_nonempty, cbuf_local_desc, ctl_local_port_cfg};

endmodule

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
    output logic local_cbuf_pop_valid,
    output kntb_class_e local_cbuf_pop_class,
    input logic cbuf_local_pop_credit,
    input logic [NUM_CLASSES-1:0] cbuf_local_voq_nonempty,
    input logic cbuf_local_desc_valid,
    input logic cbuf_local_desc_empty,
    input kntb_desc_idx_t cbuf_local_desc_idx,
    input kntb_desc_t cbuf_local_desc,
    output logic local_cbuf_free_valid,
    output kntb_desc_idx_t local_cbuf_free_idx,
    output logic local_cbuf_free_answer,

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
    output logic local_egr_read,
    output logic local_egr_stand_in,
    input logic egr_local_pop,

    // an interrupt write waits at the head of the msi-x queue of this port
    input logic msix_local_waiting,

    // purge of a contained or blocked port, with the posted writes the egress has retired
    input logic ctn_local_fenced,
    input logic ctn_local_unavail,
    input logic [NUM_PORTS-1:0] ctn_local_purge,
    input logic [NUM_PORTS-1:0] ctn_local_purge_fence,
    input kntb_seq_t [NUM_PORTS-1:0] egr_local_retired_seq,
    output logic [NUM_PORTS-1:0] local_ctn_purge_done,

    // register-read completion toward the own host dropped by a purge, and any
    // bar0 request of the own host dropped while fenced
    output logic local_regs_read_drop,
    output logic local_regs_bar0_drop
);

  localparam int unsigned REQ_W = $bits(kntb_local_req_t);
  localparam int unsigned PENDING_W = $bits(kntb_local_pending_t);
  localparam int unsigned RSP_W = $bits(kntb_bar0_rsp_t);
  localparam int unsigned IDX_W = $bits(kntb_desc_idx_t);
  localparam int unsigned STAND_IN_W = $bits(kntb_local_stand_in_t);

  typedef logic [LOCAL_INFLIGHT_W-1:0] inflight_t;

  if (PORT >= NUM_PORTS) begin : g_port_check
    $error("kntb_local: PORT %0d out of range", PORT);
  end

  localparam int unsigned SLOT_CNT_W = $clog2(CBUF_POP_SLOTS + 1);

  // link inputs
  logic credit_q;
  logic nonempty_q;
  logic desc_valid_q;
  logic desc_empty_q;
  kntb_desc_idx_t desc_idx_q;
  kntb_desc_t desc_q;
  logic desc_item;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
      nonempty_q <= 1'b0;
      desc_valid_q <= 1'b0;
      desc_empty_q <= 1'b0;
    end else begin
      credit_q <= cbuf_local_pop_credit;
      nonempty_q <= cbuf_local_voq_nonempty[LOCAL_QUEUE_CLASS];
      desc_valid_q <= cbuf_local_desc_valid;
      desc_empty_q <= cbuf_local_desc_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (cbuf_local_desc_valid) begin
      desc_idx_q <= cbuf_local_desc_idx;
      desc_q <= cbuf_local_desc;
    end
  end

  assign desc_item = desc_valid_q && !desc_empty_q;

  // own port fenced
  // register the level as the egress of this port does, so a head dropped here is never granted
  logic fenced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_q <= 1'b0;
    end else begin
      fenced_q <= ctn_local_fenced;
    end
  end

  // own port unavailable
  logic unavail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unavail_q <= 1'b0;
    end else begin
      unavail_q <= ctn_local_unavail;
    end
  end

  // count a descriptor in flight from its pop until its free leaves or the pop is answered empty,
  // because that cap is what keeps the response queue, which has no ready, from overflowing
  logic active_q;
  inflight_t inflight_q;
  logic [SLOT_CNT_W-1:0] slots_q;
  inflight_t pending_q;
  logic probe_q;
  logic pop_issue;
  logic free_fire;
  logic empty_answer;

  // a pop after an empty answer waits for the earlier answers, so a stale hint wastes one pop
  assign pop_issue = active_q && nonempty_q && inflight_q < inflight_t'(LOCAL_INFLIGHT) &&
      ((slots_q != '0) || credit_q) && (!probe_q || pending_q == '0);
  assign empty_answer = desc_valid_q && desc_empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      inflight_q <= '0;
      slots_q <= SLOT_CNT_W'(CBUF_POP_SLOTS);
      pending_q <= '0;
      probe_q <= 1'b0;
      local_cbuf_pop_valid <= 1'b0;
    end else begin
      active_q <= 1'b1;
      local_cbuf_pop_valid <= pop_issue;
      inflight_q <= inflight_q + inflight_t'(pop_issue) - inflight_t'(free_fire) -
          inflight_t'(empty_answer);
      if (pop_issue != credit_q) begin
        slots_q <= pop_issue ? slots_q - 1'b1 : slots_q + 1'b1;
      end
      if (pop_issue != desc_valid_q) begin
        pending_q <= pop_issue ? pending_q + 1'b1 : pending_q - 1'b1;
      end
      if (desc_valid_q) begin
        probe_q <= desc_empty_q;
      end else if (!nonempty_q) begin
        probe_q <= 1'b0;
      end
    end
  end

  assign local_cbuf_pop_class = LOCAL_QUEUE_CLASS;

  // descriptor decode
  kntb_local_req_t return_req;
  logic memory_read;

  assign memory_read = desc_q.tlp_type inside {TLP_MRD, TLP_MRDLK};

  always_comb begin
    return_req.desc_idx = desc_idx_q;
    return_req.kind = desc_q.local_kind;

    return_req.bar0.write = desc_q.tlp_type == TLP_MWR;
    return_req.bar0.offset = desc_q.addr[BAR0_LOG2-1:2];
    return_req.bar0.two_dw = desc_q.length == LEN_W'(2);
    return_req.bar0.first_be = desc_q.first_be;
    return_req.bar0.last_be = desc_q.last_be;
    return_req.bar0.data = 64'(desc_q.cells);

    return_req.cpl.requester_id = desc_q.requester_id;
    return_req.cpl.tag = desc_q.tag;
    return_req.cpl.length = desc_q.length;
    return_req.cpl.attr = desc_q.attr;
    return_req.cpl.tc = desc_q.tc;
    return_req.cpl.status = desc_q.local_kind == LOCAL_REJECT_CA ? CPL_CA : CPL_UR;
    return_req.cpl.stand_in = desc_q.local_kind == LOCAL_REJECT_CA && desc_q.peer_valid &&
        desc_q.peer_port != kntb_port_t'(PORT);
    return_req.cpl.stand_in_port = desc_q.peer_port;

    // non-memory requests complete with byte count 4 at lower address 0
    if (memory_read) begin
      return_req.cpl.byte_count = read_byte_count(desc_q.length, desc_q.first_be,
                                                  desc_q.last_be);
      return_req.cpl.lower_addr = {
        desc_q.addr[LA_W-1:2], first_byte_offset(desc_q.first_be)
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
      .push_valid(desc_item),
      .push_data (return_req),
      .pop       (req_pop),
      .head_valid(req_head_valid),
      .head_data (req_head)
  );

  // register access
  localparam int unsigned REGS_SLOT_CNT_W = $clog2(REGS_BAR0_SLOTS + 1);

  logic [REGS_SLOT_CNT_W-1:0] regs_slots_q;
  logic regs_send;
  logic regs_req_valid_q;
  kntb_bar0_req_t regs_req_q;

  assign req_is_bar0 = req_head.kind == LOCAL_BAR0;
  assign regs_send = req_head_valid && req_is_bar0 && regs_slots_q != '0 && !fenced_q;
  assign req_pop = req_head_valid && (fenced_q || !req_is_bar0 || regs_send);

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

  // a bar0 write, a descriptor of no local kind or any request dropped while
  // fenced is done once it leaves the request queue
  logic write_free_push;
  logic pending_push;
  kntb_local_pending_t pending_entry;

  assign write_free_push = req_pop && (fenced_q || (req_is_bar0 ? req_head.bar0.write :
                                                    req_head.kind == LOCAL_NONE));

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

  // build stamps
  // A completer abort standing in for peer x follows only the posted writes of x. Its stamp for
  // every other peer is that peer's retire count, which the egress finds met at once.
  kntb_seq_t [NUM_PORTS-1:0] built_stamp;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (pending_head.cpl.stand_in && pending_head.cpl.stand_in_port != kntb_port_t'(port)) begin
        built_stamp[port] = egr_local_retired_seq[port];
      end else begin
        built_stamp[port] = ing_local_posted_enq_seq[port];
      end
    end
  end

  // completion build
  kntb_local_out_t built;
  logic with_data;

  assign with_data = pending_head.read && !rsp_head.error;

  always_comb begin
    built.desc_idx = pending_head.desc_idx;
    built.read = pending_head.read;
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
    built.tlp.data = with_data ? rsp_head.data : '0;
    built.tlp.stamp = built_stamp;
  end

  // internal queue, a ring with a valid and a mark bit per entry
  localparam int unsigned OUT_PTR_W = $clog2(LOCAL_INFLIGHT);

  logic out_push;
  logic stand_in_push;

  assign out_push = pending_pop && !pending_head.cpl.stand_in;
  assign stand_in_push = pending_pop && pending_head.cpl.stand_in;

  kntb_local_out_t out_mem[LOCAL_INFLIGHT];
  logic [LOCAL_INFLIGHT-1:0] out_valid_q;
  logic [LOCAL_INFLIGHT-1:0] out_mark_q;
  logic [OUT_PTR_W-1:0] out_wr_ptr_q;
  logic [OUT_PTR_W-1:0] out_rd_ptr_q;
  logic out_head_valid;
  kntb_local_out_t out_head;
  logic out_head_mark;
  logic out_drop;
  logic out_remove;

  // purge marks
  // mark a completion whose stamp for the purged port lies in its outstanding window, because
  // the egress holds exactly those unmet in the next cycle. Block purges free no posted write.
  logic [NUM_PORTS-1:0] purge_q;
  logic [NUM_PORTS-1:0] purge_fence_q;
  logic [NUM_PORTS-1:0] mark_purge;
  logic [LOCAL_INFLIGHT-1:0] entry_hit;
  logic built_hit;

  assign mark_purge = purge_q & purge_fence_q;

  always_comb begin
    for (int entry = 0; entry < LOCAL_INFLIGHT; entry++) begin
      entry_hit[entry] = out_valid_q[entry] && purge_hit(
          mark_purge, out_mem[entry].tlp.stamp, egr_local_retired_seq, ing_local_posted_enq_seq
      );
    end
    built_hit = purge_hit(mark_purge, built.tlp.stamp, egr_local_retired_seq,
                          ing_local_posted_enq_seq);
  end

  // stand-in queue
  // A completer abort for an unavailable peer waits in a queue of its own, so it can leave ahead of
  // earlier completions that still wait for the posted writes of every peer.
  kntb_local_stand_in_t stand_in_entry;
  logic stand_in_valid;
  kntb_local_stand_in_t stand_in_head;
  logic stand_in_pop;
  kntb_internal_tlp_t stand_in_tlp;

  assign stand_in_entry.desc_idx = pending_head.desc_idx;
  assign stand_in_entry.cpl = pending_head.cpl;
  assign stand_in_entry.stamp = built_stamp;

  kntb_local_fifo #(
      .WIDTH(STAND_IN_W),
      .DEPTH(LOCAL_INFLIGHT)
  ) u_stand_in_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stand_in_push),
      .push_data (stand_in_entry),
      .pop       (stand_in_pop),
      .head_valid(stand_in_valid),
      .head_data (stand_in_head)
  );

  always_comb begin
    stand_in_tlp.hdr = '0;
    stand_in_tlp.hdr.tlp_type = TLP_CPL;
    stand_in_tlp.hdr.requester_id = stand_in_head.cpl.requester_id;
    stand_in_tlp.hdr.tag = stand_in_head.cpl.tag;
    stand_in_tlp.hdr.attr = stand_in_head.cpl.attr;
    stand_in_tlp.hdr.tc = stand_in_head.cpl.tc;
    stand_in_tlp.hdr.completer_id = ctl_local_port_cfg.bdf;
    stand_in_tlp.hdr.cpl_status = stand_in_head.cpl.status;
    stand_in_tlp.hdr.byte_count = stand_in_head.cpl.byte_count;
    stand_in_tlp.hdr.lower_addr = stand_in_head.cpl.lower_addr;
    stand_in_tlp.data = '0;
    stand_in_tlp.stamp = stand_in_head.stamp;
  end

  // offered head
  // The offer moves to the other queue only when its head leaves, is absent or waits for its
  // stamp or an interrupt write. The egress computes the same window check one cycle later and
  // holds the completion on the same valid of the msi-x queue, so it never grants a head that is
  // withdrawn.
  logic offer_stand_in_q;
  logic block_drop_q;
  logic offer_next;
  logic offer_free;
  logic offer_valid;
  logic offer_unmet;
  logic out_unmet;
  logic stand_in_unmet;

  // a stamp unmet for any peer
  localparam logic [NUM_PORTS-1:0] PEERS = ~(NUM_PORTS'(1) << PORT);

  // The egress holds every completion but a stand-in CA while an interrupt write waits, so the
  // internal head counts as unmet meanwhile and a stand-in CA behind it is offered in its place.
  assign out_unmet = out_head_valid && (msix_local_waiting || purge_hit(
      PEERS, out_head.tlp.stamp, egr_local_retired_seq, ing_local_posted_enq_seq
  ));
  assign stand_in_unmet = stand_in_valid && purge_hit(
      PEERS, stand_in_head.stamp, egr_local_retired_seq, ing_local_posted_enq_seq
  );
  assign offer_valid = offer_stand_in_q ? stand_in_valid : out_head_valid;
  assign offer_unmet = offer_stand_in_q ? stand_in_unmet : out_unmet;
  assign offer_free = out_remove || !offer_valid || offer_unmet;

  // while fenced or blocked both queues drop, the ring first
  always_comb begin
    if (fenced_q || block_drop_q) begin
      offer_next = stand_in_valid && !out_head_valid;
    end else begin
      offer_next = stand_in_valid && !stand_in_unmet && (!out_head_valid || out_unmet);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_stand_in_q <= 1'b0;
    end else if (offer_free) begin
      offer_stand_in_q <= offer_next;
    end
  end

  // head leaves or drops
  // From the registered block purge of the own port until the release, every completion at a head
  // answers a request the host sent before its block, and the egress grants nothing meanwhile.
  assign out_drop = (fenced_q || block_drop_q) && offer_valid && !egr_local_pop;
  assign out_remove = egr_local_pop || out_drop;
  assign stand_in_pop = out_remove && offer_stand_in_q;

  // purge done
  // answer each own-port purge while fenced only once every descriptor in flight has been freed, so
  // the port is never released with a completion still queued for it
  logic [1:0] drain_owed_q;
  logic drain_answer;
  logic drained;
  logic own_fence_purge;

  assign own_fence_purge = purge_q[PORT] && fenced_q;
  assign drained = inflight_q == '0 && !pop_issue;
  assign drain_answer = drain_owed_q != '0 && drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q <= '0;
      purge_fence_q <= '0;
      block_drop_q <= 1'b0;
      drain_owed_q <= '0;
      local_ctn_purge_done <= '0;
      out_valid_q <= '0;
      out_mark_q <= '0;
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
    end else begin
      purge_q <= ctn_local_purge;
      purge_fence_q <= ctn_local_purge_fence;
      block_drop_q <= unavail_q && (block_drop_q || (purge_q[PORT] && !purge_fence_q[PORT]));
      drain_owed_q <= drain_owed_q + 2'(own_fence_purge) - 2'(drain_answer);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port == PORT) begin
          local_ctn_purge_done[port] <= (purge_q[port] && !own_fence_purge) || drain_answer;
        end else begin
          local_ctn_purge_done[port] <= purge_q[port];
        end
      end
      out_mark_q <= out_mark_q | entry_hit;
      if (out_remove && !offer_stand_in_q) begin
        out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
        out_valid_q[out_rd_ptr_q] <= 1'b0;
      end
      if (out_push) begin
        out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
        out_valid_q[out_wr_ptr_q] <= 1'b1;
        out_mark_q[out_wr_ptr_q] <= built_hit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_mem[out_wr_ptr_q] <= built;
    end
  end

  assign out_head = out_mem[out_rd_ptr_q];
  assign out_head_valid = out_valid_q[out_rd_ptr_q];
  assign out_head_mark = out_mark_q[out_rd_ptr_q];

  // a marked register-read completion leaves as a completer abort without data
  always_comb begin
    local_egr_tlp = out_head.tlp;
    if (out_head_mark && out_head.tlp.hdr.tlp_type == TLP_CPLD) begin
      local_egr_tlp.hdr.tlp_type = TLP_CPL;
      local_egr_tlp.hdr.length = '0;
      local_egr_tlp.hdr.cpl_status = CPL_CA;
      local_egr_tlp.data = '0;
    end
    if (offer_stand_in_q) begin
      local_egr_tlp = stand_in_tlp;
    end
  end

  assign local_egr_valid = offer_valid && !fenced_q && !block_drop_q;
  assign local_egr_read = out_head.read && !offer_stand_in_q;
  assign local_egr_stand_in = offer_stand_in_q;

  // drop counts
  // a bar0 request dropped before the register file counts as a bar0 drop only, and a block counts
  // its dropped rejects and completer aborts with the register reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_regs_bar0_drop <= 1'b0;
      local_regs_read_drop <= 1'b0;
    end else begin
      local_regs_bar0_drop <= req_pop && fenced_q && req_is_bar0;
      local_regs_read_drop <= out_drop && (local_egr_read || (block_drop_q && !fenced_q));
    end
  end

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
      .push_valid(out_remove),
      .push_data (offer_stand_in_q ? stand_in_head.desc_idx : out_head.desc_idx),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_cbuf_free_valid <= 1'b0;
      local_cbuf_free_idx <= '0;
    end else begin
      local_cbuf_free_valid <= free_fire;
      if (free_fire) begin
        local_cbuf_free_idx <= answer_free_valid ? answer_free_idx : write_free_idx;
      end
    end
  end

  // the local unit frees every descriptor it pops
  assign local_cbuf_free_answer = 1'b0;

  logic unused_fields;
  assign unused_fields = ^{cbuf_local_voq_nonempty, desc_q, ctl_local_port_cfg};

endmodule

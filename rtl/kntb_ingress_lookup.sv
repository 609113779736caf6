module kntb_ingress_lookup
  import kntb_pkg::*;
  import kntb_ingress_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // header queue head
    input logic hq_lookup_valid,
    input kntb_hq_entry_t hq_lookup_entry,
    output logic lookup_hq_advance,

    // configuration
    input kntb_cfg_t regs_ing_cfg,
    input kntb_fw_entry_t [FW_ENTRIES-1:0] regs_ing_fw_table,
    input kntb_table_wr_t regs_ing_seg_wr,
    input logic regs_ing_seg_rd_req,
    input logic [SEG_W-1:0] regs_ing_seg_rd_index,
    output logic ing_regs_seg_rd_valid,
    output logic [63:0] ing_regs_seg_rd_data,
    input logic regs_ing_lookup_commit,

    // cell buffer
    output logic ing_cbuf_enq_valid,
    input logic cbuf_ing_enq_ready,
    output kntb_port_t ing_cbuf_enq_dest,
    output kntb_class_e ing_cbuf_enq_class,
    output kntb_desc_t ing_cbuf_enq_desc,
    output kntb_enq_op_e ing_cbuf_enq_op,
    output kntb_desc_idx_t ing_cbuf_enq_link_idx,
    input kntb_desc_idx_t cbuf_ing_enq_idx,
    input logic cbuf_ing_synth_ready,
    output logic ing_cbuf_drop_valid,
    input logic cbuf_ing_drop_ready,
    output logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells,
    output logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
    output logic ing_cbuf_drop_cells_only,

    // tracker
    output logic ing_trk_lookup_valid,
    input logic trk_ing_lookup_ready,
    output kntb_tlp_hdr_t ing_trk_lookup_hdr,
    input logic trk_ing_result_valid,
    input kntb_trk_result_t trk_ing_result,
    output logic ing_trk_op_credit,
    output logic ing_trk_held_valid,
    output logic ing_trk_held_dropped,
    output logic [TLP_CELL_CNT_W-1:0] ing_trk_held_cells,
    output logic [TRK_W-1:0] ing_trk_held_entry,
    output kntb_desc_idx_t ing_trk_held_desc,
    output logic [NUM_PORTS-1:0] ing_trk_synth_skip,

    // containment, already registered
    input logic ctn_lookup_fenced,
    input logic [NUM_PORTS-1:0] ctn_lookup_unavail,
    input logic ctn_lookup_blocked,
    output logic lookup_fence_drop,
    output logic lookup_bar0_fence_drop,
    output logic lookup_block_drop,

    // ordering and errors
    output kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq,
    output logic ing_egr_contain_epoch,
    output kntb_err_event_t ing_regs_err,

    output logic lookup_hold,
    output logic lookup_busy
);

  localparam int unsigned TRK_IDX_W = TRK_RESULT_DEPTH_W;
  localparam int unsigned PAGE_HALF_W = PAGE_W / 2;

  kntb_port_regs_t own_regs;
  assign own_regs = regs_ing_cfg.port[PORT];

  logic [LOOKUP_WRITES_W-1:0] lookup_writes;

  logic stage1_valid;
  logic stage2_valid;
  logic stage3_valid;
  logic stage4_valid;
  logic stage1_advance;
  logic stage2_advance;
  logic stage3_advance;
  logic stage4_advance;
  logic stage1_trk_sent;
  logic stage1_trk_ok;
  logic stage5_free;

  kntb_lookup_stage2_t stage1_next;
  kntb_lookup_stage2_t stage2;
  kntb_lookup_stage3_t stage2_next;
  kntb_lookup_stage3_t stage3;
  kntb_lookup_stage4_t stage3_next;
  kntb_lookup_stage4_t stage4;

  logic xlate_steal;
  logic [SEG_W-1:0] stage1_segment;
  logic stage1_firewall_pass;
  logic stage1_lookup_write;
  logic xlate_hit;
  kntb_port_t xlate_peer;
  logic [ADDR_W-1:0] xlate_addr;

  logic [TRK_RESULT_DEPTH-1:0][$bits(kntb_trk_result_t)-1:0] trk_fifo;
  logic [TRK_IDX_W:0] trk_fifo_write;
  logic [TRK_IDX_W:0] trk_fifo_read;
  logic trk_fifo_empty;
  kntb_trk_result_t trk_head;
  logic stage4_needs_trk;
  logic trk_op_head;
  logic trk_op_take;
  logic trk_op_unavail;
  logic trk_op_skip;
  logic synth_ok;
  logic synth_recent_q;
  kntb_desc_t op_desc;
  logic [TRK_W-1:0] hold_entry_q;
  logic held_valid_q;
  logic held_dropped_q;
  logic [TLP_CELL_CNT_W-1:0] held_cells_q;
  logic hold_pending_q;
  logic hold_malformed_q;
  logic hold_end;
  logic hold_drop_end;
  logic [TRK_W-1:0] held_entry_q;
  kntb_desc_idx_t held_desc_q;
  logic op_credit_q;
  logic [NUM_PORTS-1:0] synth_skip_q;

  kntb_seq_t order_stamp;
  logic order_valid;
  kntb_port_t order_dest;
  logic order_posted;
  logic order_use_id;
  logic [ID_W-1:0] order_id;

  logic decide_enq;
  kntb_port_t decide_dest;
  kntb_class_e decide_class;
  kntb_desc_t decide_desc;
  logic decide_drop;
  logic decide_cells_only;
  kntb_err_code_e decide_err;
  logic decide_peer_order;
  logic decide_peer_lookup;
  logic decide_fence_drop;
  logic decide_block_drop;

  logic err_valid;
  kntb_err_code_e err_code;
  kntb_tlp_hdr_t err_hdr;

  // stage 1: classify, firewall, segment read, tracker lookup
  always_comb begin
    // only some header fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    kntb_tlp_hdr_t hdr;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LEN_W:0] request_dws;
    logic memory_request;

    hdr = hq_lookup_entry.hdr;
    memory_request = hdr.tlp_type inside {TLP_MRD, TLP_MWR};
    request_dws = length_dws(hdr.length);

    stage1_next = '0;
    stage1_next.entry = hq_lookup_entry;
    stage1_next.firewall_pass = stage1_firewall_pass;
    stage1_next.segment = stage1_segment;
    stage1_next.bar2 = hq_lookup_entry.bar_hit.bar2;
    stage1_next.page_cross = ({1'b0, hdr.addr[PAGE_LOG2-1:2]} + request_dws) > (LEN_W + 1)'(1024);

    // keep a completion cut short by the fence from the tracker, which would count its bytes
    // as queued although the fence drops them
    if (hq_lookup_entry.malformed || hq_lookup_entry.discard) begin
      stage1_next.route = ROUTE_MALFORMED;
    end else if (hdr.tlp_type inside {TLP_CPL, TLP_CPLD}) begin
      stage1_next.route = ROUTE_CPL;
    end else if (memory_request && hq_lookup_entry.bar_hit.bar0) begin
      stage1_next.route = (hdr.length inside {LEN_W'(1), LEN_W'(2)}) ? ROUTE_BAR0 : ROUTE_BAR0_BAD;
    end else if (memory_request &&
        (hq_lookup_entry.bar_hit.bar2 || hq_lookup_entry.bar_hit.bar4)) begin
      stage1_next.route = ROUTE_PEER_REQ;
    end else begin
      stage1_next.route = ROUTE_UNSUPPORTED;
    end

    stage1_lookup_write = (stage1_next.route == ROUTE_BAR0) && (hdr.tlp_type == TLP_MWR) &&
        (hdr.addr[BAR0_LOG2-1:PAGE_LOG2] == BAR0_LOOKUP_PAGE);
  end

  kntb_firewall u_firewall (
      .regs_fw_enable        (own_regs.firewall_enable),
      .regs_fw_table         (regs_ing_fw_table),
      .lookup_fw_requester_id(hq_lookup_entry.hdr.requester_id),
      .fw_lookup_pass        (stage1_firewall_pass)
  );

  // a bar0 write to lookup state holds every later header until it has committed
  assign lookup_hold = lookup_writes != '0;

  assign ing_trk_lookup_valid = stage1_valid && (stage1_next.route == ROUTE_CPL) &&
      !stage1_trk_sent;
  assign ing_trk_lookup_hdr = hq_lookup_entry.hdr;
  assign stage1_trk_ok = (stage1_next.route != ROUTE_CPL) || stage1_trk_sent ||
      trk_ing_lookup_ready;

  assign stage1_valid = hq_lookup_valid;
  assign stage1_advance = stage1_valid && (!stage2_valid || stage2_advance) && !lookup_hold &&
      !xlate_steal && stage1_trk_ok;
  assign lookup_hq_advance = stage1_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_trk_sent <= 1'b0;
      lookup_writes   <= '0;
    end else begin
      if (stage1_advance) begin
        stage1_trk_sent <= 1'b0;
      end else if (ing_trk_lookup_valid && trk_ing_lookup_ready) begin
        stage1_trk_sent <= 1'b1;
      end
      // a fenced port may lose a counted write to the fence or to the purge of its local
      // queue, so the count is cleared and a late commit finds it zero
      if (ctn_lookup_fenced) begin
        lookup_writes <= '0;
      end else begin
        lookup_writes <= lookup_writes + LOOKUP_WRITES_W'(stage1_advance && stage1_lookup_write) -
            LOOKUP_WRITES_W'(regs_ing_lookup_commit && (lookup_writes != '0));
      end
    end
  end

  // stage 2: translation and partition
  kntb_xlate #(
      .PORT(PORT)
  ) u_xlate (
      .clk(clk),
      .rst_n(rst_n),
      .regs_xlate_port(own_regs),
      .regs_ing_seg_wr(regs_ing_seg_wr),
      .regs_ing_seg_rd_req(regs_ing_seg_rd_req),
      .regs_ing_seg_rd_index(regs_ing_seg_rd_index),
      .ing_regs_seg_rd_valid(ing_regs_seg_rd_valid),
      .ing_regs_seg_rd_data(ing_regs_seg_rd_data),
      .lookup_xlate_first_addr(hq_lookup_entry.hdr.addr),
      .xlate_lookup_first_segment(stage1_segment),
      .lookup_xlate_first_read    (stage1_advance && (stage1_next.route == ROUTE_PEER_REQ) &&
                                 !stage1_next.bar2),
      .xlate_lookup_steal(xlate_steal),
      .lookup_xlate_second_hold   (stage2_valid && !stage2_advance &&
                                 (stage2.route == ROUTE_PEER_REQ) && !stage2.bar2),
      .lookup_xlate_second_segment(stage2.segment),
      .lookup_xlate_second_addr(stage2.entry.hdr.addr),
      .lookup_xlate_second_bar2(stage2.bar2),
      .lookup_xlate_second_cross(stage2.page_cross),
      .xlate_lookup_hit(xlate_hit),
      .xlate_lookup_peer(xlate_peer),
      .xlate_lookup_addr(xlate_addr)
  );

  always_comb begin
    stage2_next.base = stage2;
    stage2_next.xlate_hit = xlate_hit;
    stage2_next.peer = xlate_peer;
    stage2_next.addr = xlate_addr;
    stage2_next.partition_pass = regs_ing_cfg.partition[PORT][xlate_peer];
  end

  // stage 3: destination aperture
  // compare the page in two halves and join them in stage 4, to keep a full-page compare off
  // the path from the register values
  always_comb begin
    logic [PAGE_W-1:0] page;
    // only the aperture of the peer is read
    /* verilator lint_off UNUSEDSIGNAL */
    kntb_port_regs_t peer_regs;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PAGE_W-1:0] base;
    logic [PAGE_W-1:0] limit;
    page = stage3.addr[ADDR_W-1:PAGE_LOG2];
    peer_regs = regs_ing_cfg.port[stage3.peer];
    base = peer_regs.aperture_base;
    limit = peer_regs.aperture_limit;
    stage3_next.base = stage3;
    stage3_next.base_high_above = page[PAGE_W-1:PAGE_HALF_W] > base[PAGE_W-1:PAGE_HALF_W];
    stage3_next.base_high_equal = page[PAGE_W-1:PAGE_HALF_W] == base[PAGE_W-1:PAGE_HALF_W];
    stage3_next.base_low_reached = page[PAGE_HALF_W-1:0] >= base[PAGE_HALF_W-1:0];
    stage3_next.limit_high_below = page[PAGE_W-1:PAGE_HALF_W] < limit[PAGE_W-1:PAGE_HALF_W];
    stage3_next.limit_high_equal = page[PAGE_W-1:PAGE_HALF_W] == limit[PAGE_W-1:PAGE_HALF_W];
    stage3_next.limit_low_below = page[PAGE_HALF_W-1:0] < limit[PAGE_HALF_W-1:0];
    stage3_next.limit_low_equal = page[PAGE_HALF_W-1:0] == limit[PAGE_HALF_W-1:0];
  end

  // stage 4: outcome, ordering stamp and tracker result
  assign stage4_needs_trk = stage4.base.base.route == ROUTE_CPL;
  assign trk_fifo_empty = trk_fifo_write == trk_fifo_read;
  assign trk_head = trk_fifo[trk_fifo_read[TRK_IDX_W-1:0]];

  kntb_ingress_decide #(
      .PORT(PORT)
  ) u_decide (
      .lookup_decide_stage      (stage4),
      .lookup_decide_trk_head   (trk_head),
      .ctn_lookup_fenced        (ctn_lookup_fenced),
      .ctn_lookup_unavail       (ctn_lookup_unavail),
      .ctn_lookup_blocked       (ctn_lookup_blocked),
      .decide_lookup_enq        (decide_enq),
      .decide_lookup_dest       (decide_dest),
      .decide_lookup_class      (decide_class),
      .decide_lookup_desc       (decide_desc),
      .decide_lookup_drop       (decide_drop),
      .decide_lookup_cells_only (decide_cells_only),
      .decide_lookup_err        (decide_err),
      .decide_lookup_peer_order (decide_peer_order),
      .decide_lookup_peer_lookup(decide_peer_lookup),
      .decide_lookup_fence_drop (decide_fence_drop),
      .decide_lookup_block_drop (decide_block_drop)
  );

  assign lookup_fence_drop = stage4_advance && decide_fence_drop;
  assign lookup_bar0_fence_drop = lookup_fence_drop && stage4.base.base.route == ROUTE_BAR0;
  assign lookup_block_drop = stage4_advance && decide_block_drop;

  // stage 4 ordering key
  always_comb begin
    // only some header fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    kntb_tlp_hdr_t hdr;
    /* verilator lint_on UNUSEDSIGNAL */
    hdr = stage4.base.base.entry.hdr;
    order_posted = hdr.tlp_type == TLP_MWR;
    order_use_id = hdr.attr.ido;
    if (trk_op_head) begin
      order_posted = 1'b0;
      order_use_id = 1'b0;
      order_dest   = trk_head.source;
      order_id     = '0;
    end else if (stage4.base.base.route == ROUTE_CPL) begin
      order_dest = trk_head.source;
      order_id   = hdr.completer_id;
    end else begin
      order_dest = stage4.base.peer;
      order_id   = hdr.requester_id;
    end
  end

  // every release from a fence starts a new epoch
  logic fenced_q;
  logic epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_q <= 1'b0;
      epoch_q  <= 1'b0;
    end else begin
      fenced_q <= ctn_lookup_fenced;
      if (fenced_q && !ctn_lookup_fenced) begin
        epoch_q <= !epoch_q;
      end
    end
  end

  assign ing_egr_contain_epoch = epoch_q;

  // A posted write that the fence drops is counted nowhere, so the stamps of later completions
  // toward the same requester do not cover it and the purge marks of the egress would miss them.
  // Such completions are flagged instead, and the egress treats them as if their stamp lay
  // behind a purged write.
  logic [NUM_PORTS-1:0] fence_write_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_write_drop_q <= '0;
    end else if (!ctn_lookup_fenced) begin
      fence_write_drop_q <= '0;
    end else if (stage4_advance && decide_fence_drop && decide_peer_lookup &&
                 (stage4.base.base.entry.hdr.tlp_type == TLP_MWR)) begin
      fence_write_drop_q[stage4.base.peer] <= 1'b1;
    end
  end

  // only posted writes move the counters and they always go to the translated peer, so the
  // containment terms come from that peer and not from the completion path
  assign order_valid = stage4_advance && decide_peer_lookup && !ctn_lookup_fenced &&
      !stage4.base.base.entry.discard && !ctn_lookup_unavail[stage4.base.peer];

  kntb_ingress_order u_order (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_order_valid(order_valid),
      .lookup_order_dest(order_dest),
      .lookup_order_posted(order_posted),
      .lookup_order_use_id(order_use_id),
      .lookup_order_id(order_id),
      .order_lookup_stamp(order_stamp),
      .lookup_order_enq_posted(ing_cbuf_enq_valid && cbuf_ing_enq_ready &&
                             (ing_cbuf_enq_class == CLS_P) &&
                             (ing_cbuf_enq_desc.local_kind == LOCAL_NONE)),
      .lookup_order_enq_dest(ing_cbuf_enq_dest),
      .ing_egr_posted_enq_seq(ing_egr_posted_enq_seq)
  );

  // TLPs and tracker operations still to be stamped or enqueued
  assign lookup_busy = stage2_valid || stage3_valid || stage4_valid || !trk_fifo_empty ||
      trk_ing_result_valid || ing_cbuf_enq_valid;

  // stage advance, from the output backwards
  assign stage5_free = (!ing_cbuf_enq_valid || cbuf_ing_enq_ready) &&
      (!ing_cbuf_drop_valid || cbuf_ing_drop_ready);
  assign stage4_advance = stage4_valid && stage5_free && !trk_op_head &&
      (!stage4_needs_trk || !trk_fifo_empty);
  assign stage3_advance = stage3_valid && (!stage4_valid || stage4_advance);
  assign stage2_advance = stage2_valid && (!stage3_valid || stage3_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
      stage4_valid <= 1'b0;
    end else begin
      if (stage1_advance) begin
        stage2_valid <= 1'b1;
      end else if (stage2_advance) begin
        stage2_valid <= 1'b0;
      end
      if (stage2_advance) begin
        stage3_valid <= 1'b1;
      end else if (stage3_advance) begin
        stage3_valid <= 1'b0;
      end
      if (stage3_advance) begin
        stage4_valid <= 1'b1;
      end else if (stage4_advance) begin
        stage4_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_advance) begin
      stage2 <= stage1_next;
    end
    if (stage2_advance) begin
      stage3 <= stage2_next;
    end
    if (stage3_advance) begin
      stage4 <= stage3_next;
    end
  end

  // tracker results, in lookup order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_fifo_write <= '0;
      trk_fifo_read  <= '0;
    end else begin
      if (trk_ing_result_valid) begin
        trk_fifo_write <= trk_fifo_write + 1'b1;
      end
      if ((stage4_advance && stage4_needs_trk) || trk_op_take || trk_op_skip) begin
        trk_fifo_read <= trk_fifo_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trk_ing_result_valid) begin
      trk_fifo[trk_fifo_write[TRK_IDX_W-1:0]] <= trk_ing_result;
    end
  end

  // stage 5: cell buffer requests and error event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_cbuf_enq_valid <= 1'b0;
      ing_cbuf_drop_valid <= 1'b0;
      hold_pending_q <= 1'b0;
      hold_malformed_q <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      if (trk_op_take) begin
        ing_cbuf_enq_valid <= 1'b1;
        ing_cbuf_drop_valid <= 1'b0;
        hold_pending_q <= 1'b0;
      end else if (stage4_advance) begin
        ing_cbuf_enq_valid <= decide_enq;
        ing_cbuf_drop_valid <= decide_drop;
        hold_pending_q <= stage4_needs_trk && trk_head.action == TRK_DO_HOLD;
        hold_malformed_q <= stage4_needs_trk && trk_head.malformed;
      end else begin
        if (cbuf_ing_enq_ready) begin
          ing_cbuf_enq_valid <= 1'b0;
        end
        if (cbuf_ing_drop_ready) begin
          ing_cbuf_drop_valid <= 1'b0;
        end
      end
      err_valid <= stage4_advance && (decide_err != ERR_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (trk_op_take) begin
      ing_cbuf_enq_dest <= trk_head.source;
      ing_cbuf_enq_class <= CLS_CPL;
      ing_cbuf_enq_desc <= op_desc;
      ing_cbuf_enq_op <= trk_op_unavail ? ENQ_FREE : trk_op_code(trk_head.action);
      ing_cbuf_enq_link_idx <= trk_head.desc_idx;
    end else if (stage4_advance) begin
      ing_cbuf_enq_dest <= decide_dest;
      ing_cbuf_enq_class <= decide_class;
      ing_cbuf_enq_desc <= decide_desc;
      ing_cbuf_enq_op <= (stage4_needs_trk && trk_head.action == TRK_DO_HOLD) ? ENQ_HOLD : ENQ_QUEUE;
      hold_entry_q <= trk_head.entry;
      if (decide_peer_order) begin
        ing_cbuf_enq_desc.stamp <= order_stamp;
      end
      ing_cbuf_enq_desc.contain_epoch <= epoch_q;
      ing_cbuf_enq_desc.behind_fence_drop <= ctn_lookup_fenced &&
          (stage4.base.base.route == ROUTE_CPL) && !stage4.base.base.entry.hdr.attr.ro &&
          fence_write_drop_q[trk_head.source];
      ing_cbuf_drop_cells <= stage4.base.base.entry.cells;
      ing_cbuf_drop_num_cells <= stage4.base.base.entry.num_cells;
      ing_cbuf_drop_cells_only <= decide_cells_only;
      err_code <= decide_err;
      err_hdr <= stage4.base.base.entry.hdr;
    end
  end

  assign ing_regs_err = '{valid: err_valid, code: err_code, hdr: err_hdr};

  // tracker operations
  assign trk_op_head = !trk_fifo_empty && !trk_head.lookup;
  assign synth_ok = cbuf_ing_synth_ready && !synth_recent_q &&
      !(ing_cbuf_enq_valid && ing_cbuf_enq_op == ENQ_SYNTH);
  // drop an error completion toward an unavailable requester, because queued it would hold a
  // synthesized descriptor until that port's purge, which can wait for this one
  assign trk_op_skip = trk_op_head && trk_head.action == TRK_DO_SYNTH &&
      ctn_lookup_unavail[trk_head.source];
  // free a held completion that the tracker links toward an unavailable requester, because the
  // purge may have detached that queue and a descriptor linked behind it would stay there
  assign trk_op_unavail = trk_head.action == TRK_DO_LINK && ctn_lookup_unavail[trk_head.source];
  assign trk_op_take = trk_op_head && !trk_op_skip && stage5_free &&
      (trk_head.action != TRK_DO_SYNTH || synth_ok);

  always_comb begin
    op_desc = '0;
    op_desc.tlp_type = TLP_CPL;
    op_desc.requester_id = trk_head.requester_id;
    op_desc.tag = trk_head.tag;
    op_desc.attr = trk_head.attr;
    op_desc.tc = trk_head.tc;
    op_desc.cpl_status = trk_head.cpl_status;
    op_desc.byte_count = trk_head.byte_count;
    op_desc.lower_addr = trk_head.lower_addr;
    op_desc.trk_entry = trk_head.entry;
    op_desc.trk_first = trk_head.first;
    op_desc.stamp = order_stamp;
    op_desc.contain_epoch = epoch_q;
    op_desc.local_kind = LOCAL_NONE;
  end

  // held descriptors go back to the tracker with their entry, and so does a completion the
  // tracker held that the outcome decision dropped, so that the entry stops waiting for it
  assign hold_end = ing_cbuf_enq_valid && cbuf_ing_enq_ready && ing_cbuf_enq_op == ENQ_HOLD;
  assign hold_drop_end = ing_cbuf_drop_valid && cbuf_ing_drop_ready && !ing_cbuf_drop_cells_only &&
      hold_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_dropped_q <= 1'b0;
      op_credit_q <= 1'b0;
      synth_recent_q <= 1'b0;
      synth_skip_q <= '0;
    end else begin
      held_valid_q <= hold_end || hold_drop_end;
      held_dropped_q <= hold_drop_end;
      op_credit_q <= trk_op_take || trk_op_skip;
      // the tracker counts a skipped error completion as a built-completion descriptor given back
      synth_skip_q <= NUM_PORTS'(trk_op_skip) << trk_head.source;
      synth_recent_q <= ing_cbuf_enq_valid && cbuf_ing_enq_ready && ing_cbuf_enq_op == ENQ_SYNTH;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_end || hold_drop_end) begin
      held_entry_q <= hold_entry_q;
      held_desc_q  <= cbuf_ing_enq_idx;
      // a malformed completion took nothing from the split-read pool
      held_cells_q <= (hold_drop_end && !hold_malformed_q) ? ing_cbuf_drop_num_cells : '0;
    end
  end

  assign ing_trk_held_valid = held_valid_q;
  assign ing_trk_held_dropped = held_dropped_q;
  assign ing_trk_held_cells = held_cells_q;
  assign ing_trk_held_entry = held_entry_q;
  assign ing_trk_held_desc = held_desc_q;
  assign ing_trk_op_credit = op_credit_q;
  assign ing_trk_synth_skip = synth_skip_q;

endmodule

module kntb_cellbuf
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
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
    input logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] ing_cbuf_arrival_data_credits,
    input logic ing_cbuf_enq_valid,
    output logic cbuf_ing_enq_ready,
    input kntb_enq_op_e ing_cbuf_enq_op,
    input kntb_port_t ing_cbuf_enq_dest,
    input kntb_class_e ing_cbuf_enq_class,
    input kntb_desc_t ing_cbuf_enq_desc,
    input kntb_desc_idx_t ing_cbuf_enq_link_idx,
    output kntb_desc_idx_t cbuf_ing_enq_idx,
    output logic cbuf_ing_synth_ready,
    input logic ing_cbuf_drop_valid,
    output logic cbuf_ing_drop_ready,
    input logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells,
    input logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
    input logic ing_cbuf_drop_cells_only,

    // client link, one client per destination port; the own-port client is
    // the local unit
    input logic [NUM_PORTS-1:0] egr_cbuf_pop_valid,
    input kntb_class_e [NUM_PORTS-1:0] egr_cbuf_pop_class,
    output logic [NUM_PORTS-1:0] cbuf_egr_pop_credit,
    output logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
    output logic [NUM_PORTS-1:0] cbuf_egr_desc_empty,
    output kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class,
    output kntb_desc_idx_t [NUM_PORTS-1:0] cbuf_egr_desc_idx,
    output kntb_desc_t [NUM_PORTS-1:0] cbuf_egr_desc,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
    input logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
    input kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr,
    input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
    input logic [NUM_PORTS-1:0] egr_cbuf_rd_keep,
    output logic [NUM_PORTS-1:0] cbuf_egr_rd_credit,
    output logic [NUM_PORTS-1:0] cbuf_egr_rd_valid,
    output logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag,
    output kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data,
    output logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
    input kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
    input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead,

    // split-read reservation pool, taken by the egress and returned by the
    // tracker of this port
    output logic [CELL_CNT_W-1:0] cbuf_egr_split_room,
    input logic egr_cbuf_split_take_valid,
    input logic [CELL_CNT_W-1:0] egr_cbuf_split_take_cells,
    input logic trk_cbuf_split_return_valid,
    input logic [CELL_CNT_W-1:0] trk_cbuf_split_return_cells,

    // containment
    input logic ctn_fenced,
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    input logic [NUM_PORTS-1:0] ctn_unavail,
    output logic [NUM_PORTS-1:0] cbuf_ctn_purge_done,
    output logic [NUM_PORTS-1:0] cbuf_egr_purged_posted,
    output logic cbuf_ctn_enq_busy,

    // built-completion descriptors given back, toward the tracker of this port
    output logic [FREE_SOURCES-1:0] cbuf_trk_synth_release,
    output kntb_port_t [FREE_SOURCES-1:0] cbuf_trk_synth_dest,
    output logic [NUM_PORTS-1:0] cbuf_trk_synth_discard,

    // receive credits and errors
    output kntb_credit_inc_t [NUM_CLASSES-1:0] ntb_ctl_rx_credit,
    output kntb_err_event_t cbuf_regs_err,
    output logic [NUM_PORTS-1:0] cbuf_regs_cell_corrected,
    output logic cbuf_regs_bar0_drop,

    // cell error injection
    input kntb_ecc_inject_t regs_cbuf_ecc_inject,
    output logic cbuf_regs_ecc_inject_done
);

  localparam int unsigned WQ_DEPTH = 8;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned SPLIT_W = CELL_CNT_W + 1;

  logic cells_ready;
  logic descs_ready;
  logic fatal_q;
  logic fenced_q;
  logic fenced_prev_q;

  // cell allocation
  logic [NUM_BANKS-1:0] read_free_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] read_free_row;
  logic drop_free_valid;
  kntb_cell_ptr_t drop_free_ptr;
  logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count;

  kntb_cellbuf_alloc u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (cells_ready),
      .alloc_ptr      (cbuf_ing_cell_alloc_ptr),
      .alloc_valid    (cbuf_ing_cell_alloc_valid),
      .alloc_use      (ing_cbuf_cell_wr_valid),
      .read_free_valid(read_free_valid),
      .read_free_row  (read_free_row),
      .drop_free_valid(drop_free_valid),
      .drop_free_ptr  (drop_free_ptr),
      .bank_free_count(bank_free_count)
  );

  // cell banks
  logic [WQ_DEPTH-1:0] wq_valid_next;
  logic [WQ_DEPTH-1:0] wq_pop;
  // read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(WQ_DEPTH):0] wq_count;
  logic write_plan_error;
  logic [NUM_PORTS-1:0][$clog2(CBUF_RD_SLOTS+1)-1:0] read_held;
  logic [NUM_PORTS-1:0] read_grant;
  kntb_cell_ptr_t [NUM_PORTS-1:0] read_grant_ptr;
  logic [NUM_PORTS-1:0] read_grant_keep;
  logic [NUM_PORTS-1:0][$clog2(CBUF_POP_SLOTS+1)-1:0] pop_held;
  logic [NUM_PORTS-1:0] pop_grant;
  logic pop_on_nonempty;
  logic pop_stalled;
  logic relink_fire;
  logic purge_busy;
  logic [$clog2(SYNTH_DESCS+1)-1:0] synth_held;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_PORTS-1:0] cell_corrected;
  logic [NUM_PORTS-1:0] cell_uncorrectable;
  kntb_ecc_inject_t ecc_inject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_inject_q <= '0;
    end else begin
      ecc_inject_q <= regs_cbuf_ecc_inject;
    end
  end

  kntb_cellbuf_cells #(
      .PORT    (PORT),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_cells (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ing_cbuf_cell_wr_valid   (ing_cbuf_cell_wr_valid),
      .ing_cbuf_cell_wr_data    (ing_cbuf_cell_wr_data),
      .cell_wr_ptr              (cbuf_ing_cell_alloc_ptr),
      .wq_valid_next            (wq_valid_next),
      .wq_pop                   (wq_pop),
      .wq_count                 (wq_count),
      .write_plan_error         (write_plan_error),
      .egr_cbuf_rd_valid        (egr_cbuf_rd_valid),
      .egr_cbuf_rd_ptr          (egr_cbuf_rd_ptr),
      .egr_cbuf_rd_tag          (egr_cbuf_rd_tag),
      .egr_cbuf_rd_keep         (egr_cbuf_rd_keep),
      .cbuf_egr_rd_credit       (cbuf_egr_rd_credit),
      .cbuf_egr_rd_valid        (cbuf_egr_rd_valid),
      .cbuf_egr_rd_tag          (cbuf_egr_rd_tag),
      .cbuf_egr_rd_data         (cbuf_egr_rd_data),
      .cbuf_egr_rd_uncorrectable(cbuf_egr_rd_uncorrectable),
      .read_held                (read_held),
      .read_grant               (read_grant),
      .read_grant_ptr           (read_grant_ptr),
      .read_grant_keep          (read_grant_keep),
      .read_free_valid          (read_free_valid),
      .read_free_row            (read_free_row),
      .ecc_corrected            (cell_corrected),
      .ecc_uncorrectable        (cell_uncorrectable),
      .ecc_inject               (ecc_inject_q),
      .ecc_inject_done          (cbuf_regs_ecc_inject_done)
  );

  // descriptors and queues
  logic list_valid;
  logic list_side;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] list_cells;
  logic [TLP_CELL_CNT_W-1:0] list_num_cells;
  logic [TLP_CELL_CNT_W-1:0] list_first;
  // read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic list_partial;
  kntb_desc_idx_t list_idx;
  // verilator lint_on UNUSEDSIGNAL
  logic list_free;
  logic side_list_free;
  logic list_busy;
  logic header_end;
  logic header_queued;
  logic [FREE_SOURCES-1:0] release_valid;
  logic [FREE_SOURCES-1:0] release_desc;
  kntb_class_e [FREE_SOURCES-1:0] release_credit_class;
  logic [FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] release_cells;
  kntb_port_t [FREE_SOURCES-1:0] release_dest;
  kntb_class_e [FREE_SOURCES-1:0] release_queue_class;
  logic [FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] split_release_cells;
  // verilator lint_off UNUSEDSIGNAL
  logic [DESC_CNT_W-1:0] desc_free_count;
  logic desc_take;
  kntb_desc_idx_t desc_take_idx;
  logic [FREE_SOURCES-1:0] desc_push;
  kntb_desc_idx_t [FREE_SOURCES-1:0] desc_push_idx;
  // verilator lint_on UNUSEDSIGNAL
  logic desc_corrected;
  logic desc_uncorrectable;
  logic walk_bar0_free;
  logic enq_busy;

  kntb_cellbuf_queues #(
      .PORT    (PORT),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_queues (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (descs_ready),
      .ing_cbuf_enq_valid    (ing_cbuf_enq_valid),
      .cbuf_ing_enq_ready    (cbuf_ing_enq_ready),
      .ing_cbuf_enq_op       (ing_cbuf_enq_op),
      .ing_cbuf_enq_dest     (ing_cbuf_enq_dest),
      .ing_cbuf_enq_class    (ing_cbuf_enq_class),
      .ing_cbuf_enq_desc     (ing_cbuf_enq_desc),
      .ing_cbuf_enq_link_idx (ing_cbuf_enq_link_idx),
      .cbuf_ing_enq_idx      (cbuf_ing_enq_idx),
      .cbuf_ing_synth_ready  (cbuf_ing_synth_ready),
      .wq_valid_next         (wq_valid_next),
      .wq_pop                (wq_pop),
      .egr_cbuf_pop_valid    (egr_cbuf_pop_valid),
      .egr_cbuf_pop_class    (egr_cbuf_pop_class),
      .cbuf_egr_pop_credit   (cbuf_egr_pop_credit),
      .cbuf_egr_desc_valid   (cbuf_egr_desc_valid),
      .cbuf_egr_desc_empty   (cbuf_egr_desc_empty),
      .cbuf_egr_desc_class   (cbuf_egr_desc_class),
      .cbuf_egr_desc_idx     (cbuf_egr_desc_idx),
      .cbuf_egr_desc         (cbuf_egr_desc),
      .cbuf_egr_voq_nonempty (cbuf_egr_voq_nonempty),
      .egr_cbuf_free_valid   (egr_cbuf_free_valid),
      .egr_cbuf_free_idx     (egr_cbuf_free_idx),
      .egr_cbuf_free_answer  (egr_cbuf_free_answer),
      .egr_cbuf_free_cells   (egr_cbuf_free_cells),
      .egr_cbuf_free_lead    (egr_cbuf_free_lead),
      .ctn_purge             (ctn_purge),
      .ctn_purge_fence       (ctn_purge_fence),
      .ctn_unavail           (ctn_unavail),
      .cbuf_ctn_purge_done   (cbuf_ctn_purge_done),
      .cbuf_egr_purged_posted(cbuf_egr_purged_posted),
      .walk_bar0_free        (walk_bar0_free),
      .enq_busy              (enq_busy),
      .list_valid            (list_valid),
      .list_side             (list_side),
      .list_cells            (list_cells),
      .list_num_cells        (list_num_cells),
      .list_first            (list_first),
      .list_partial          (list_partial),
      .list_idx              (list_idx),
      .list_free             (list_free),
      .side_list_free        (side_list_free),
      .list_busy             (list_busy),
      .header_end            (header_end),
      .header_queued         (header_queued),
      .release_valid         (release_valid),
      .release_desc          (release_desc),
      .release_credit_class  (release_credit_class),
      .release_cells         (release_cells),
      .release_dest          (release_dest),
      .release_queue_class   (release_queue_class),
      .split_release_cells   (split_release_cells),
      .synth_release         (cbuf_trk_synth_release),
      .synth_discarded       (cbuf_trk_synth_discard),
      .pop_held              (pop_held),
      .pop_grant             (pop_grant),
      .pop_on_nonempty       (pop_on_nonempty),
      .pop_stalled           (pop_stalled),
      .relink_fire           (relink_fire),
      .purge_busy            (purge_busy),
      .synth_held            (synth_held),
      .desc_free_count       (desc_free_count),
      .desc_take             (desc_take),
      .desc_take_idx         (desc_take_idx),
      .desc_push             (desc_push),
      .desc_push_idx         (desc_push_idx),
      .desc_corrected        (desc_corrected),
      .desc_uncorrectable    (desc_uncorrectable)
  );

  assign cbuf_trk_synth_dest = release_dest;

  // enqueues in flight, which hold a fence release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbuf_ctn_enq_busy <= 1'b0;
    end else begin
      cbuf_ctn_enq_busy <= enq_busy;
    end
  end

  // Cells of ingress drops and of descriptors freed inside the buffer are freed one per cycle.
  // The drops take turns with the buffer's own lists cycle by cycle while both hold cells, so the
  // purge walk keeps at least every other cycle however fast the ingress drops. The cells of an
  // ENQ_FREE have a list of their own, which takes turns with the list of the walk and the client
  // frees in the same way, so that the tracker operations behind an ENQ_FREE do not wait for the
  // walk. While the own port is fenced the drops go first and the ENQ_FREE list next, because
  // the fence walk of the own tracker waits for both, and the fenced ingress drops and the
  // tracker frees only what was held at the fence.
  logic internal_list_valid_q;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] internal_list_cells_q;
  logic [TLP_CELL_CNT_W-1:0] internal_list_num_q;
  logic [TLP_CELL_CNT_W-1:0] internal_list_first_q;
  logic side_list_valid_q;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] side_list_cells_q;
  logic [TLP_CELL_CNT_W-1:0] side_list_num_q;
  logic [TLP_CELL_CNT_W-1:0] side_list_first_q;

  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] drop_cells_q;
  logic [TLP_CELL_CNT_W-1:0] drop_left_q;
  logic [TLP_CELL_CNT_W-1:0] drop_next_q;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] internal_cells_q;
  logic [TLP_CELL_CNT_W-1:0] internal_left_q;
  logic [TLP_CELL_CNT_W-1:0] internal_next_q;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] side_cells_q;
  logic [TLP_CELL_CNT_W-1:0] side_left_q;
  logic [TLP_CELL_CNT_W-1:0] side_next_q;
  logic internal_turn_q;
  logic side_turn_q;
  logic own_left;
  logic drop_grant;
  logic own_grant;
  logic side_grant;
  logic internal_grant;
  logic drop_fire;
  logic take_internal;
  logic take_side;

  assign own_left = internal_left_q != '0 || side_left_q != '0;
  assign drop_grant = drop_left_q != '0 && (!own_left || !internal_turn_q || fenced_q);
  assign own_grant = own_left && !drop_grant;
  assign side_grant = own_grant && side_left_q != '0
      && (internal_left_q == '0 || side_turn_q || fenced_q);
  assign internal_grant = own_grant && !side_grant;
  assign drop_free_valid = drop_grant || own_grant;
  assign drop_free_ptr = drop_grant ? drop_cells_q[drop_next_q[2:0]]
      : side_grant ? side_cells_q[side_next_q[2:0]] : internal_cells_q[internal_next_q[2:0]];
  assign cbuf_ing_drop_ready = cells_ready
      && (drop_left_q == '0 || (drop_left_q == TLP_CELL_CNT_W'(1) && drop_grant));
  assign drop_fire = ing_cbuf_drop_valid && cbuf_ing_drop_ready;
  assign take_internal = internal_list_valid_q
      && (internal_left_q == '0 || (internal_left_q == TLP_CELL_CNT_W'(1) && internal_grant));
  assign take_side = side_list_valid_q
      && (side_left_q == '0 || (side_left_q == TLP_CELL_CNT_W'(1) && side_grant));
  // the store read that makes the next list may start in the cycle the waiting one is taken
  assign list_free = !internal_list_valid_q || take_internal;
  assign side_list_free = !side_list_valid_q || take_side;
  assign list_busy = internal_list_valid_q || internal_left_q != '0 || side_list_valid_q
      || side_left_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_left_q <= '0;
      drop_next_q <= '0;
      internal_left_q <= '0;
      internal_next_q <= '0;
      side_left_q <= '0;
      side_next_q <= '0;
      internal_turn_q <= 1'b0;
      side_turn_q <= 1'b1;
      internal_list_valid_q <= 1'b0;
      side_list_valid_q <= 1'b0;
    end else begin
      if (drop_fire) begin
        drop_left_q <= ing_cbuf_drop_num_cells;
        drop_next_q <= '0;
      end else if (drop_grant) begin
        drop_left_q <= drop_left_q - TLP_CELL_CNT_W'(1);
        drop_next_q <= drop_next_q + TLP_CELL_CNT_W'(1);
      end
      if (take_internal) begin
        internal_left_q <= internal_list_num_q;
        internal_next_q <= internal_list_first_q;
      end else if (internal_grant) begin
        internal_left_q <= internal_left_q - TLP_CELL_CNT_W'(1);
        internal_next_q <= internal_next_q + TLP_CELL_CNT_W'(1);
      end
      if (take_side) begin
        side_left_q <= side_list_num_q;
        side_next_q <= side_list_first_q;
      end else if (side_grant) begin
        side_left_q <= side_left_q - TLP_CELL_CNT_W'(1);
        side_next_q <= side_next_q + TLP_CELL_CNT_W'(1);
      end
      if (drop_grant) begin
        internal_turn_q <= 1'b1;
      end else if (own_grant) begin
        internal_turn_q <= 1'b0;
      end
      if (side_grant) begin
        side_turn_q <= 1'b0;
      end else if (internal_grant) begin
        side_turn_q <= 1'b1;
      end
      if (list_valid && !list_side) begin
        internal_list_valid_q <= 1'b1;
      end else if (take_internal) begin
        internal_list_valid_q <= 1'b0;
      end
      if (list_valid && list_side) begin
        side_list_valid_q <= 1'b1;
      end else if (take_side) begin
        side_list_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_fire) begin
      drop_cells_q <= ing_cbuf_drop_cells;
    end
    if (take_internal) begin
      internal_cells_q <= internal_list_cells_q;
    end
    if (take_side) begin
      side_cells_q <= side_list_cells_q;
    end
    if (list_valid && !list_side) begin
      internal_list_cells_q <= list_cells;
      internal_list_num_q   <= list_num_cells;
      internal_list_first_q <= list_first;
    end
    if (list_valid && list_side) begin
      side_list_cells_q <= list_cells;
      side_list_num_q   <= list_num_cells;
      side_list_first_q <= list_first;
    end
  end

  // split-read reservation pool
  logic [SPLIT_W-1:0] split_used_q;
  logic [SPLIT_W-1:0] split_used_next;

  always_comb begin
    split_used_next = split_used_q;
    if (egr_cbuf_split_take_valid) begin
      split_used_next = split_used_next + SPLIT_W'(egr_cbuf_split_take_cells);
    end
    if (trk_cbuf_split_return_valid) begin
      split_used_next = split_used_next - SPLIT_W'(trk_cbuf_split_return_cells);
    end
    for (int source = 0; source < FREE_SOURCES; source++) begin
      split_used_next = split_used_next - SPLIT_W'(split_release_cells[source]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_used_q <= '0;
      cbuf_egr_split_room <= '0;
    end else begin
      split_used_q <= split_used_next;
      cbuf_egr_split_room <= (SPLIT_W'(regs_cbuf_cfg.port[PORT].split_pool) > split_used_next)
          ? CELL_CNT_W'(SPLIT_W'(regs_cbuf_cfg.port[PORT].split_pool) - split_used_next) : '0;
    end
  end

  // no credits while the port is fenced; the credits outstanding are void
  // once it is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_q <= 1'b0;
      fenced_prev_q <= 1'b0;
    end else begin
      fenced_q <= ctn_fenced;
      fenced_prev_q <= fenced_q;
    end
  end

  // receive credits; the accounting view is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  count_t committed_cells;
  count_t committed_headers;
  logic [COUNT_W-1:0] headers_in_flight;
  logic pool_overcommitted;
  // verilator lint_on UNUSEDSIGNAL

  kntb_cellbuf_credit #(
      .PORT    (PORT),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_credit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_dest_cap        (regs_cbuf_cfg.port[PORT].dest_cap),
      .cfg_cell_reserve    (regs_cbuf_cfg.port[PORT].cell_reserve),
      .cfg_desc_reserve    (regs_cbuf_cfg.port[PORT].desc_reserve),
      .cfg_split_pool      (regs_cbuf_cfg.port[PORT].split_pool),
      .enable              (cells_ready && descs_ready && !fatal_q && !fenced_q),
      .restart             (fenced_prev_q && !fenced_q),
      .arrival_valid       (ing_cbuf_arrival_valid),
      .arrival_class       (ing_cbuf_arrival_class),
      .arrival_data_credits(ing_cbuf_arrival_data_credits),
      .cell_write          (ing_cbuf_cell_wr_valid),
      .enq_fire            (header_end),
      .enq_queued          (header_queued),
      .enq_dest            (ing_cbuf_enq_dest),
      .enq_queue_class     (ing_cbuf_enq_class),
      .enq_tlp_type        (ing_cbuf_enq_desc.tlp_type),
      .enq_length          (ing_cbuf_enq_desc.length),
      .header_drop_fire    (drop_fire && !ing_cbuf_drop_cells_only),
      .header_drop_cells   (ing_cbuf_drop_num_cells),
      .release_valid       (release_valid),
      .release_desc        (release_desc),
      .release_credit_class(release_credit_class),
      .release_cells       (release_cells),
      .release_dest        (release_dest),
      .release_queue_class (release_queue_class),
      .bank_free_count     (bank_free_count),
      .ntb_ctl_rx_credit   (ntb_ctl_rx_credit),
      .committed_cells     (committed_cells),
      .committed_headers   (committed_headers),
      .headers_in_flight   (headers_in_flight),
      .pool_overcommitted  (pool_overcommitted)
  );

  // the partition matrix is not used by the cell buffer
  logic unused_partition;
  assign unused_partition = ^regs_cbuf_cfg.partition;

  // Cell errors are reported by the egress that reads the cell, under its own port. The buffer reports only its
  // descriptor errors, and hands the corrected cells of every client to the register file.
  logic [ERR_COUNT_W-1:0] ecc_corrected_count_q;
  logic [ERR_COUNT_W-1:0] ecc_uncorrectable_count_q;
  logic [2:0] corrected_events;
  logic [2:0] uncorrectable_events;

  always_comb begin
    corrected_events = 3'(desc_corrected);
    uncorrectable_events = 3'(desc_uncorrectable);
    for (int client = 0; client < NUM_PORTS; client++) begin
      corrected_events = corrected_events + 3'(cell_corrected[client]);
      uncorrectable_events = uncorrectable_events + 3'(cell_uncorrectable[client]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_count_q <= '0;
      ecc_uncorrectable_count_q <= '0;
      fatal_q <= 1'b0;
      cbuf_regs_err <= '0;
      cbuf_regs_cell_corrected <= '0;
      cbuf_regs_bar0_drop <= 1'b0;
    end else begin
      if (ecc_corrected_count_q <= ERR_COUNT_W'((1 << ERR_COUNT_W) - 1 - NUM_PORTS - 1)) begin
        ecc_corrected_count_q <= ecc_corrected_count_q + ERR_COUNT_W'(corrected_events);
      end
      if (ecc_uncorrectable_count_q <= ERR_COUNT_W'((1 << ERR_COUNT_W) - 1 - NUM_PORTS - 1)) begin
        ecc_uncorrectable_count_q <= ecc_uncorrectable_count_q + ERR_COUNT_W'(uncorrectable_events);
      end
      if (desc_uncorrectable) begin
        fatal_q <= 1'b1;
      end
      cbuf_regs_err.valid <= desc_corrected || desc_uncorrectable;
      cbuf_regs_err.code <= desc_uncorrectable ? ERR_ECC_UNCORR
          : desc_corrected ? ERR_ECC_CORR : ERR_NONE;
      cbuf_regs_err.hdr <= '0;
      cbuf_regs_cell_corrected <= cell_corrected;
      cbuf_regs_bar0_drop <= walk_bar0_free;
    end
  end

endmodule

module cellbuf_owner_harness
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,

  input kntb_cfg_t regs_cbuf_cfg,

  // ingress
  input logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
  input kntb_beat_t [NUM_SLOTS-1:0] ing_cbuf_cell_wr_data,
  input logic [NUM_SLOTS-1:0] ing_cbuf_arrival_valid,
  input kntb_class_e [NUM_SLOTS-1:0] ing_cbuf_arrival_class,
  input logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] ing_cbuf_arrival_data_credits,
  input logic ing_cbuf_enq_valid,
  input kntb_enq_op_e ing_cbuf_enq_op,
  input kntb_port_t ing_cbuf_enq_dest,
  input kntb_class_e ing_cbuf_enq_class,
  input kntb_desc_t ing_cbuf_enq_desc,
  input kntb_desc_idx_t ing_cbuf_enq_link_idx,
  input logic ing_cbuf_drop_valid,
  input logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells,
  input logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
  input logic ing_cbuf_drop_cells_only,

  // clients
  input logic [NUM_PORTS-1:0] egr_cbuf_pop_valid,
  input kntb_class_e [NUM_PORTS-1:0] egr_cbuf_pop_class,
  input logic [NUM_PORTS-1:0] egr_cbuf_rd_valid,
  input kntb_cell_ptr_t [NUM_PORTS-1:0] egr_cbuf_rd_ptr,
  input logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] egr_cbuf_rd_tag,
  input logic [NUM_PORTS-1:0] egr_cbuf_rd_keep,
  input logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
  input kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
  input logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
  input logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
  input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead,

  // split-read pool
  input logic egr_cbuf_split_take_valid,
  input logic [CELL_CNT_W-1:0] egr_cbuf_split_take_cells,
  input logic trk_cbuf_split_return_valid,
  input logic [CELL_CNT_W-1:0] trk_cbuf_split_return_cells,

  // containment
  input logic ctn_fenced,
  input logic [NUM_PORTS-1:0] ctn_purge,
  input logic [NUM_PORTS-1:0] ctn_purge_fence,
  input logic [NUM_PORTS-1:0] ctn_unavail,

  input kntb_ecc_inject_t regs_cbuf_ecc_inject
);

  localparam int unsigned ROWS = 2;
  localparam int unsigned DESCS = 2;
  localparam int unsigned CELLS = NUM_BANKS * ROWS;
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned QUEUE_W = $clog2(NUM_QUEUES);
  localparam int unsigned LOCAL_QUEUE = PORT * NUM_CLASSES + int'(LOCAL_QUEUE_CLASS);
  localparam int unsigned COUNT_W = $clog2(CELLS + 1);
  localparam int unsigned RD_FIFO_W = $clog2(CBUF_RD_SLOTS);

  typedef logic [QUEUE_W-1:0] queue_t;

  typedef enum logic [2:0] {
    CELL_FREE,
    CELL_ARRIVING,
    CELL_OWNED,
    CELL_READING,
    CELL_RELEASING
  } cell_state_e;

  typedef enum logic [3:0] {
    DESC_FREE,
    DESC_ENQUEUED,
    DESC_HELD,
    DESC_QUEUED,
    DESC_DETACHED,
    DESC_CLIENT,
    DESC_WALKED,
    DESC_ANSWERED,
    DESC_FREEING
  } desc_state_e;

  logic reset_done = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end
  assign rst_n = reset_done;

  // buffer
  kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr;
  logic [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_valid;
  logic cbuf_ing_enq_ready;
  kntb_desc_idx_t cbuf_ing_enq_idx;
  logic cbuf_ing_synth_ready;
  logic cbuf_ing_drop_ready;
  logic [NUM_PORTS-1:0] cbuf_egr_pop_credit;
  logic [NUM_PORTS-1:0] cbuf_egr_desc_valid;
  logic [NUM_PORTS-1:0] cbuf_egr_desc_empty;
  kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class;
  kntb_desc_idx_t [NUM_PORTS-1:0] cbuf_egr_desc_idx;
  kntb_desc_t [NUM_PORTS-1:0] cbuf_egr_desc;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_credit;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_valid;
  logic [NUM_PORTS-1:0][CELL_RD_TAG_W-1:0] cbuf_egr_rd_tag;
  kntb_beat_t [NUM_PORTS-1:0] cbuf_egr_rd_data;
  logic [NUM_PORTS-1:0] cbuf_egr_rd_uncorrectable;
  logic [CELL_CNT_W-1:0] cbuf_egr_split_room;
  logic [NUM_PORTS-1:0] cbuf_ctn_purge_done;
  logic [NUM_PORTS-1:0] cbuf_egr_purged_posted;
  kntb_credit_inc_t [NUM_CLASSES-1:0] ntb_ctl_rx_credit;
  kntb_err_event_t cbuf_regs_err;
  logic [NUM_PORTS-1:0] cbuf_regs_cell_corrected;
  logic cbuf_regs_bar0_drop;
  logic cbuf_regs_ecc_inject_done;

  kntb_cellbuf #(
    .PORT(PORT)
  ) u_cellbuf (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .regs_cbuf_cfg                (regs_cbuf_cfg),
    .cbuf_ing_cell_alloc_ptr      (cbuf_ing_cell_alloc_ptr),
    .cbuf_ing_cell_alloc_valid    (cbuf_ing_cell_alloc_valid),
    .ing_cbuf_cell_wr_valid       (ing_cbuf_cell_wr_valid),
    .ing_cbuf_cell_wr_data        (ing_cbuf_cell_wr_data),
    .ing_cbuf_arrival_valid       (ing_cbuf_arrival_valid),
    .ing_cbuf_arrival_class       (ing_cbuf_arrival_class),
    .ing_cbuf_arrival_data_credits(ing_cbuf_arrival_data_credits),
    .ing_cbuf_enq_valid           (ing_cbuf_enq_valid),
    .cbuf_ing_enq_ready           (cbuf_ing_enq_ready),
    .ing_cbuf_enq_op              (ing_cbuf_enq_op),
    .ing_cbuf_enq_dest            (ing_cbuf_enq_dest),
    .ing_cbuf_enq_class           (ing_cbuf_enq_class),
    .ing_cbuf_enq_desc            (ing_cbuf_enq_desc),
    .ing_cbuf_enq_link_idx        (ing_cbuf_enq_link_idx),
    .cbuf_ing_enq_idx             (cbuf_ing_enq_idx),
    .cbuf_ing_synth_ready         (cbuf_ing_synth_ready),
    .ing_cbuf_drop_valid          (ing_cbuf_drop_valid),
    .cbuf_ing_drop_ready          (cbuf_ing_drop_ready),
    .ing_cbuf_drop_cells          (ing_cbuf_drop_cells),
    .ing_cbuf_drop_num_cells      (ing_cbuf_drop_num_cells),
    .ing_cbuf_drop_cells_only     (ing_cbuf_drop_cells_only),
    .egr_cbuf_pop_valid           (egr_cbuf_pop_valid),
    .egr_cbuf_pop_class           (egr_cbuf_pop_class),
    .cbuf_egr_pop_credit          (cbuf_egr_pop_credit),
    .cbuf_egr_desc_valid          (cbuf_egr_desc_valid),
    .cbuf_egr_desc_empty          (cbuf_egr_desc_empty),
    .cbuf_egr_desc_class          (cbuf_egr_desc_class),
    .cbuf_egr_desc_idx            (cbuf_egr_desc_idx),
    .cbuf_egr_desc                (cbuf_egr_desc),
    .cbuf_egr_voq_nonempty        (cbuf_egr_voq_nonempty),
    .egr_cbuf_rd_valid            (egr_cbuf_rd_valid),
    .egr_cbuf_rd_ptr              (egr_cbuf_rd_ptr),
    .egr_cbuf_rd_tag              (egr_cbuf_rd_tag),
    .egr_cbuf_rd_keep             (egr_cbuf_rd_keep),
    .cbuf_egr_rd_credit           (cbuf_egr_rd_credit),
    .cbuf_egr_rd_valid            (cbuf_egr_rd_valid),
    .cbuf_egr_rd_tag              (cbuf_egr_rd_tag),
    .cbuf_egr_rd_data             (cbuf_egr_rd_data),
    .cbuf_egr_rd_uncorrectable    (cbuf_egr_rd_uncorrectable),
    .egr_cbuf_free_valid          (egr_cbuf_free_valid),
    .egr_cbuf_free_idx            (egr_cbuf_free_idx),
    .egr_cbuf_free_answer         (egr_cbuf_free_answer),
    .egr_cbuf_free_cells          (egr_cbuf_free_cells),
    .egr_cbuf_free_lead           (egr_cbuf_free_lead),
    .cbuf_egr_split_room          (cbuf_egr_split_room),
    .egr_cbuf_split_take_valid    (egr_cbuf_split_take_valid),
    .egr_cbuf_split_take_cells    (egr_cbuf_split_take_cells),
    .trk_cbuf_split_return_valid  (trk_cbuf_split_return_valid),
    .trk_cbuf_split_return_cells  (trk_cbuf_split_return_cells),
    .ctn_fenced                   (ctn_fenced),
    .ctn_purge                    (ctn_purge),
    .ctn_purge_fence              (ctn_purge_fence),
    .ctn_unavail                  (ctn_unavail),
    .cbuf_ctn_purge_done          (cbuf_ctn_purge_done),
    .cbuf_egr_purged_posted       (cbuf_egr_purged_posted),
    .ntb_ctl_rx_credit            (ntb_ctl_rx_credit),
    .cbuf_regs_err                (cbuf_regs_err),
    .cbuf_regs_cell_corrected     (cbuf_regs_cell_corrected),
    .cbuf_regs_bar0_drop          (cbuf_regs_bar0_drop),
    .regs_cbuf_ecc_inject         (regs_cbuf_ecc_inject),
    .cbuf_regs_ecc_inject_done    (cbuf_regs_ecc_inject_done)
  );

  // smallest free lists the allocators take
  defparam u_cellbuf.u_alloc.ROWS = ROWS;
  defparam u_cellbuf.u_queues.u_free.DESCS = DESCS;

  // buffer events
  logic cells_ready;
  logic descs_ready;
  logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count;
  logic [NUM_PORTS-1:0] read_grant;
  kntb_cell_ptr_t [NUM_PORTS-1:0] read_grant_ptr;
  logic [NUM_PORTS-1:0] read_grant_keep;
  logic [NUM_BANKS-1:0] read_free_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] read_free_row;
  logic drop_free_valid;
  kntb_cell_ptr_t drop_free_ptr;
  logic list_valid;
  logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] list_cells;
  logic [TLP_CELL_CNT_W-1:0] list_num_cells;
  logic [TLP_CELL_CNT_W-1:0] list_first;
  logic list_partial;
  kntb_desc_idx_t list_idx;
  logic [DESC_CNT_W-1:0] desc_free_count;
  logic desc_take;
  kntb_desc_idx_t desc_take_idx;
  logic [FREE_SOURCES-1:0] desc_push;
  kntb_desc_idx_t [FREE_SOURCES-1:0] desc_push_idx;
  logic client_read;
  kntb_port_t pop_client;
  queue_t pop_queue;
  kntb_desc_idx_t pop_idx;
  logic link_fire;
  logic link_join;
  logic relink_fire;
  queue_t link_queue;
  kntb_desc_idx_t link_idx;
  logic [NUM_QUEUES-1:0] detach;
  logic walk_valid;
  logic [NUM_QUEUES-1:0] walk_hit;
  kntb_desc_idx_t walk_idx;
  logic walk_answer;
  kntb_desc_idx_t walk_answer_idx;
  logic answer_drop;
  kntb_desc_idx_t answer_drop_idx;
  logic relink_drop;
  kntb_desc_idx_t relink_drop_idx;
  logic [NUM_QUEUES-1:0] queue_nonempty;
  kntb_desc_idx_t queue_head[NUM_QUEUES];
  kntb_desc_idx_t queue_tail[NUM_QUEUES];

  assign cells_ready = u_cellbuf.cells_ready;
  assign descs_ready = u_cellbuf.descs_ready;
  assign bank_free_count = u_cellbuf.bank_free_count;
  assign read_grant = u_cellbuf.read_grant;
  assign read_grant_ptr = u_cellbuf.read_grant_ptr;
  assign read_grant_keep = u_cellbuf.read_grant_keep;
  assign read_free_valid = u_cellbuf.read_free_valid;
  assign read_free_row = u_cellbuf.read_free_row;
  assign drop_free_valid = u_cellbuf.drop_free_valid;
  assign drop_free_ptr = u_cellbuf.drop_free_ptr;
  assign list_valid = u_cellbuf.list_valid;
  assign list_cells = u_cellbuf.list_cells;
  assign list_num_cells = u_cellbuf.list_num_cells;
  assign list_first = u_cellbuf.list_first;
  assign list_partial = u_cellbuf.list_partial;
  assign list_idx = u_cellbuf.list_idx;
  assign desc_free_count = u_cellbuf.desc_free_count;
  assign desc_take = u_cellbuf.desc_take;
  assign desc_take_idx = u_cellbuf.desc_take_idx;
  assign desc_push = u_cellbuf.desc_push;
  assign desc_push_idx = u_cellbuf.desc_push_idx;
  assign client_read = u_cellbuf.u_queues.client_read;
  assign pop_client = u_cellbuf.u_queues.pop_client;
  assign pop_queue = u_cellbuf.u_queues.pop_queue;
  assign pop_idx = u_cellbuf.u_queues.pop_idx;
  assign link_fire = u_cellbuf.u_queues.link_fire;
  assign link_join = u_cellbuf.u_queues.link_join;
  assign relink_fire = u_cellbuf.u_queues.relink_fire;
  assign link_queue = u_cellbuf.u_queues.link_queue;
  assign link_idx = u_cellbuf.u_queues.link_idx;
  assign detach = u_cellbuf.u_queues.detach[NUM_QUEUES-1:0];
  assign walk_valid = u_cellbuf.u_queues.walk_valid;
  assign walk_hit = u_cellbuf.u_queues.walk_hit[NUM_QUEUES-1:0];
  assign walk_idx = u_cellbuf.u_queues.walk_idx;
  assign walk_answer = u_cellbuf.u_queues.walk_answer;
  assign walk_answer_idx = u_cellbuf.u_queues.walk_answer_idx;
  assign answer_drop = u_cellbuf.u_queues.u_pending.drop_found;
  assign answer_drop_idx = u_cellbuf.u_queues.u_pending.answer_idx;
  assign relink_drop = u_cellbuf.u_queues.u_pending.drop_held;
  assign relink_drop_idx = u_cellbuf.u_queues.u_pending.relink_idx_q;
  assign queue_nonempty = u_cellbuf.u_queues.nonempty_q[NUM_QUEUES-1:0];
  assign queue_head = u_cellbuf.u_queues.head_q;
  assign queue_tail = u_cellbuf.u_queues.tail_q;

  function automatic int unsigned cell_of(input kntb_cell_ptr_t ptr);
    return int'(ptr[CELL_W-1-:BANK_W]) * ROWS + int'(ptr[0]);
  endfunction

  function automatic logic in_range(input kntb_cell_ptr_t ptr);
    return int'(ptr[ROW_W-1:0]) < ROWS;
  endfunction

  function automatic queue_t queue_of(input kntb_port_t dest, input kntb_class_e queue_class);
    return queue_t'(int'(dest) * NUM_CLASSES + int'(queue_class));
  endfunction

  function automatic kntb_class_e class_of(input queue_t queue);
    return kntb_class_e'(int'(queue) % NUM_CLASSES);
  endfunction

  function automatic logic [TLP_CELL_CNT_W-1:0] cells_of(input kntb_desc_t desc);
    logic [7:0] credits;
    credits = data_credits(desc.length);
    return tlp_has_data(desc.tlp_type) ? TLP_CELL_CNT_W'((10'(credits) + 10'd3) >> 2) : '0;
  endfunction

  // shadow of every cell and descriptor
  cell_state_e cell_state_q[CELLS];
  kntb_desc_idx_t cell_owner_q[CELLS];
  logic [2:0] cell_position_q[CELLS];
  logic [CELLS-1:0] cell_asked_q;
  desc_state_e desc_state_q[DESCS];
  queue_t desc_queue_q[DESCS];
  kntb_port_t desc_client_q[DESCS];
  logic [DESCS-1:0] desc_delivered_q;
  logic [DESCS-1:0] desc_bare_q;
  logic [DESCS-1:0] desc_partial_q;
  logic [TLP_CELL_CNT_W-1:0] desc_lead_q[DESCS];
  logic [TLP_CELL_CNT_W-1:0] desc_cells_q[DESCS];
  logic [DESCS-1:0][DESCS-1:0] older_q;
  logic [2:0] pushing_q;

  cell_state_e cell_state_d[CELLS];
  kntb_desc_idx_t cell_owner_d[CELLS];
  logic [2:0] cell_position_d[CELLS];
  logic [CELLS-1:0] cell_asked_d;
  desc_state_e desc_state_d[DESCS];
  queue_t desc_queue_d[DESCS];
  kntb_port_t desc_client_d[DESCS];
  logic [DESCS-1:0] desc_delivered_d;
  logic [DESCS-1:0] desc_bare_d;
  logic [DESCS-1:0] desc_partial_d;
  logic [TLP_CELL_CNT_W-1:0] desc_lead_d[DESCS];
  logic [TLP_CELL_CNT_W-1:0] desc_cells_d[DESCS];
  logic [DESCS-1:0][DESCS-1:0] older_d;
  logic [2:0] pushes;

  // client slots and the cell of every read still waiting for its credit
  logic [NUM_PORTS-1:0][$clog2(CBUF_POP_SLOTS+1)-1:0] pop_slots_q;
  logic [NUM_PORTS-1:0][$clog2(CBUF_RD_SLOTS+1)-1:0] read_count_q;
  logic [NUM_PORTS-1:0][RD_FIFO_W-1:0] read_head_q;
  logic [2:0] read_cell_q[NUM_PORTS][CBUF_RD_SLOTS];

  // containment pulses owed per port, and the fence of the last pulse
  logic [NUM_PORTS-1:0][1:0] purge_owed_q;
  logic [NUM_PORTS-1:0] purge_fence_q;
  logic [NUM_PORTS-1:0] purged_q;
  logic [NUM_PORTS-1:0] unavail_q;

  // cover state
  logic walked_pair_q;
  logic detached_pair_q;

  function automatic logic in_list(input desc_state_e state, input queue_t queue,
                                   input desc_state_e list_state, input queue_t list_queue);
    return state == list_state && queue == list_queue;
  endfunction

  // a descriptor has a read of its cells waiting for a credit
  function automatic logic reading(input kntb_port_t client, input kntb_desc_idx_t desc);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < CBUF_RD_SLOTS; slot++) begin
      if (slot < int'(read_count_q[client])) begin
        found |= cell_owner_q[read_cell_q[client][RD_FIFO_W'(int'(read_head_q[client]) + slot)]] == desc;
      end
    end
    return found;
  endfunction

  // inputs: what the ingress, the clients and the containment unit promise
  always_comb begin
    if (!rst_n) begin
      assume (ing_cbuf_cell_wr_valid == '0);
      assume (!ing_cbuf_enq_valid);
      assume (!ing_cbuf_drop_valid);
      assume (egr_cbuf_pop_valid == '0);
      assume (egr_cbuf_rd_valid == '0);
      assume (egr_cbuf_free_valid == '0);
      assume (ctn_purge == '0);
      assume (ctn_unavail == '0);
    end

    // cell writes on offered pointers
    assume (!ing_cbuf_cell_wr_valid[1] || ing_cbuf_cell_wr_valid[0]);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (ing_cbuf_cell_wr_valid[slot]) assume (cbuf_ing_cell_alloc_valid[slot]);
    end

    // Payload and header fields that the buffer only carries are held at zero, and so are the read
    // tags, to keep the store's code words small for the solver. No ownership decision reads them.
    assume (egr_cbuf_rd_tag == '0);
    assume (ing_cbuf_enq_desc.addr == '0 && ing_cbuf_enq_desc.requester_id == '0);
    assume (ing_cbuf_enq_desc.tag == '0 && ing_cbuf_enq_desc.first_be == '0);
    assume (ing_cbuf_enq_desc.last_be == '0 && ing_cbuf_enq_desc.attr == '0);
    assume (ing_cbuf_enq_desc.tc == '0 && !ing_cbuf_enq_desc.poisoned);
    assume (ing_cbuf_enq_desc.byte_count == '0 && ing_cbuf_enq_desc.lower_addr == '0);
    assume (ing_cbuf_enq_desc.stamp == '0 && ing_cbuf_enq_desc.trk_entry == '0);
    assume (ing_cbuf_enq_desc.trk_first == '0 && !ing_cbuf_enq_desc.contain_epoch);
    assume (!ing_cbuf_enq_desc.order_free);

    // enqueues name the cells the ingress wrote for them, each once
    if (ing_cbuf_enq_valid) begin
      assume (ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD, ENQ_LINK, ENQ_FREE, ENQ_SYNTH});
      assume (ing_cbuf_enq_class inside {CLS_P, CLS_NP, CLS_CPL});
      if (ing_cbuf_enq_op == ENQ_QUEUE && ing_cbuf_enq_dest == kntb_port_t'(PORT)) begin
        assume (ing_cbuf_enq_class == LOCAL_QUEUE_CLASS);
      end
      if (ing_cbuf_enq_op == ENQ_QUEUE && ing_cbuf_enq_dest != kntb_port_t'(PORT)) begin
        assume (ing_cbuf_enq_class == tlp_class(ing_cbuf_enq_desc.tlp_type));
        if (ing_cbuf_enq_class == CLS_NP) assume (ing_cbuf_enq_desc.tlp_type == TLP_MRD);
        if (ing_cbuf_enq_class == CLS_P) assume (ing_cbuf_enq_desc.tlp_type inside {TLP_MWR, TLP_MSG, TLP_MSGD});
      end
      if (ing_cbuf_enq_op inside {ENQ_HOLD, ENQ_SYNTH}) begin
        assume (ing_cbuf_enq_dest != kntb_port_t'(PORT));
        assume (ing_cbuf_enq_desc.tlp_type inside {TLP_CPL, TLP_CPLD});
      end
      if (ing_cbuf_enq_op == ENQ_SYNTH) assume (ing_cbuf_enq_desc.tlp_type == TLP_CPL);
      if (ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD} && ing_cbuf_enq_dest != kntb_port_t'(PORT)) begin
        for (int number = 0; number < MAX_TLP_CELLS; number++) begin
          if (TLP_CELL_CNT_W'(number) < cells_of(ing_cbuf_enq_desc)) begin
            assume (in_range(ing_cbuf_enq_desc.cells[number]));
            assume (cell_state_q[cell_of(ing_cbuf_enq_desc.cells[number])] == CELL_ARRIVING);
            for (int other = 0; other < number; other++) begin
              assume (ing_cbuf_enq_desc.cells[other] != ing_cbuf_enq_desc.cells[number]);
            end
          end
        end
      end
      if (ing_cbuf_enq_op inside {ENQ_LINK, ENQ_FREE}) begin
        assume (int'(ing_cbuf_enq_link_idx) < DESCS);
        assume (desc_state_q[ing_cbuf_enq_link_idx] == DESC_HELD);
        assume (ing_cbuf_enq_dest != kntb_port_t'(PORT));
      end
    end

    // drops give back written cells that no enqueue took
    if (ing_cbuf_drop_valid) begin
      assume (int'(ing_cbuf_drop_num_cells) <= MAX_TLP_CELLS);
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < ing_cbuf_drop_num_cells) begin
          assume (in_range(ing_cbuf_drop_cells[number]));
          assume (cell_state_q[cell_of(ing_cbuf_drop_cells[number])] == CELL_ARRIVING);
          for (int other = 0; other < number; other++) begin
            assume (ing_cbuf_drop_cells[other] != ing_cbuf_drop_cells[number]);
          end
          if (ing_cbuf_enq_valid && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD}
              && ing_cbuf_enq_dest != kntb_port_t'(PORT)) begin
            for (int other = 0; other < MAX_TLP_CELLS; other++) begin
              if (TLP_CELL_CNT_W'(other) < cells_of(ing_cbuf_enq_desc)) begin
                assume (ing_cbuf_enq_desc.cells[other] != ing_cbuf_drop_cells[number]);
              end
            end
          end
        end
      end
    end

    // clients spend slots, read only the cells of descriptors they were given, and free a descriptor
    // only after every read of it has its credit back
    assume (!egr_cbuf_rd_valid[PORT]);
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_pop_valid[client]) begin
        assume (pop_slots_q[client] != '0);
        assume (egr_cbuf_pop_class[client] inside {CLS_P, CLS_NP, CLS_CPL});
      end
      if (egr_cbuf_rd_valid[client]) begin
        logic [2:0] entry;
        kntb_desc_idx_t owner;
        entry = 3'(cell_of(egr_cbuf_rd_ptr[client]));
        owner = cell_owner_q[entry];
        assume (int'(read_count_q[client]) < CBUF_RD_SLOTS);
        assume (in_range(egr_cbuf_rd_ptr[client]));
        assume (cell_state_q[entry] == CELL_OWNED && !cell_asked_q[entry]);
        assume (desc_state_q[owner] == DESC_CLIENT && desc_client_q[owner] == kntb_port_t'(client));
        assume (desc_delivered_q[owner]);
        assume (!(desc_partial_q[owner] && TLP_CELL_CNT_W'(cell_position_q[entry]) < desc_lead_q[owner]));
      end
      if (egr_cbuf_free_valid[client]) begin
        kntb_desc_idx_t desc;
        desc = egr_cbuf_free_idx[client];
        assume (int'(desc) < DESCS);
        assume (desc_state_q[desc] == DESC_CLIENT && desc_client_q[desc] == kntb_port_t'(client));
        assume (desc_delivered_q[desc]);
        assume (!reading(kntb_port_t'(client), desc));
        if (egr_cbuf_free_answer[client]) begin
          assume (!egr_cbuf_free_cells[client] && egr_cbuf_free_lead[client] == '0);
          assume (client != PORT && class_of(desc_queue_q[desc]) == CLS_NP);
          assume (desc_cells_q[desc] == '0);
        end else if (egr_cbuf_free_cells[client]) begin
          assume (egr_cbuf_free_lead[client] == '0);
          for (int entry = 0; entry < CELLS; entry++) begin
            if (cell_state_q[entry] == CELL_OWNED && cell_owner_q[entry] == desc) assume (!cell_asked_q[entry]);
          end
        end else if (egr_cbuf_free_lead[client] != '0) begin
          assume (client != PORT && class_of(desc_queue_q[desc]) == CLS_CPL);
          assume (!desc_partial_q[desc]);
          assume (egr_cbuf_free_lead[client] < desc_cells_q[desc]);
          for (int entry = 0; entry < CELLS; entry++) begin
            if (cell_state_q[entry] == CELL_OWNED && cell_owner_q[entry] == desc
                && TLP_CELL_CNT_W'(cell_position_q[entry]) < egr_cbuf_free_lead[client]) begin
              assume (!cell_asked_q[entry]);
            end
          end
        end else begin
          for (int entry = 0; entry < CELLS; entry++) begin
            if (cell_state_q[entry] == CELL_OWNED && cell_owner_q[entry] == desc
                && !(desc_partial_q[desc] && TLP_CELL_CNT_W'(cell_position_q[entry]) < desc_lead_q[desc])) begin
              assume (cell_asked_q[entry]);
            end
          end
        end
      end
    end

    // a port is purged only while unavailable, again only with the fence after a block, and made
    // available again only once every purge of it is answered
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ctn_purge[port]) begin
        assume (ctn_unavail[port] && unavail_q[port]);
        assume (purge_owed_q[port] == '0
                || (purge_owed_q[port] == 2'd1 && !purge_fence_q[port] && ctn_purge_fence[port]));
      end else begin
        assume (ctn_purge_fence[port] == purge_fence_q[port]);
      end
      if (unavail_q[port] && !ctn_unavail[port]) assume (purge_owed_q[port] == '0 && purged_q[port]);
    end
  end

  // shadow update, in the order the events take effect within a cycle
  always_comb begin
    cell_state_d = cell_state_q;
    cell_owner_d = cell_owner_q;
    cell_position_d = cell_position_q;
    cell_asked_d = cell_asked_q;
    desc_state_d = desc_state_q;
    desc_queue_d = desc_queue_q;
    desc_client_d = desc_client_q;
    desc_delivered_d = desc_delivered_q;
    desc_bare_d = desc_bare_q;
    desc_partial_d = desc_partial_q;
    desc_lead_d = desc_lead_q;
    desc_cells_d = desc_cells_q;
    older_d = older_q;
    pushes = '0;

    if (rst_n) begin
      // reads of the last cycle are back in their free lists
      for (int entry = 0; entry < CELLS; entry++) begin
        if (cell_state_q[entry] == CELL_READING) cell_state_d[entry] = CELL_FREE;
      end

      // offered and written pointers name free cells
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (cbuf_ing_cell_alloc_valid[slot]) begin
          assert (in_range(cbuf_ing_cell_alloc_ptr[slot]));
          assert (cell_state_q[cell_of(cbuf_ing_cell_alloc_ptr[slot])] == CELL_FREE);
        end
        if (ing_cbuf_cell_wr_valid[slot]) cell_state_d[cell_of(cbuf_ing_cell_alloc_ptr[slot])] = CELL_ARRIVING;
      end
      if (&cbuf_ing_cell_alloc_valid) assert (cbuf_ing_cell_alloc_ptr[0] != cbuf_ing_cell_alloc_ptr[1]);

      // a granted read names a cell of a descriptor its client holds
      for (int client = 0; client < NUM_PORTS; client++) begin
        if (read_grant[client]) begin
          logic [2:0] entry;
          entry = 3'(cell_of(read_grant_ptr[client]));
          assert (in_range(read_grant_ptr[client]));
          assert (cell_state_d[entry] == CELL_OWNED);
          assert (desc_state_q[cell_owner_q[entry]] == DESC_CLIENT);
          assert (desc_client_q[cell_owner_q[entry]] == kntb_port_t'(client));
          if (!read_grant_keep[client]) cell_state_d[entry] = CELL_READING;
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (read_free_valid[bank]) begin
          assert (int'(read_free_row[bank]) < ROWS);
          assert (cell_state_d[bank*ROWS+int'(read_free_row[bank][0])] == CELL_READING);
        end
      end

      // the release frees only cells handed to it
      if (drop_free_valid) begin
        assert (in_range(drop_free_ptr));
        assert (cell_state_d[cell_of(drop_free_ptr)] == CELL_RELEASING);
        cell_state_d[cell_of(drop_free_ptr)] = CELL_FREE;
      end

      // a released list holds exactly the cells its descriptor still owns, in place
      if (list_valid) begin
        assert (int'(list_idx) < DESCS);
        if (list_partial) begin
          assert (desc_state_q[list_idx] inside {DESC_CLIENT, DESC_FREEING} && desc_partial_q[list_idx]);
          assert (list_first == '0 && list_num_cells == desc_lead_q[list_idx]);
        end else begin
          assert (desc_state_q[list_idx] inside {DESC_FREEING, DESC_WALKED});
        end
        for (int number = 0; number < MAX_TLP_CELLS; number++) begin
          if (TLP_CELL_CNT_W'(number) < list_num_cells) begin
            logic [CELL_W-1:0] listed;
            listed = list_cells[3'(list_first)+3'(number)];
            assert (in_range(listed));
            assert (cell_state_d[cell_of(listed)] == CELL_OWNED);
            assert (cell_owner_d[cell_of(listed)] == list_idx);
            assert (cell_position_d[cell_of(listed)] == 3'(list_first) + 3'(number));
            cell_state_d[cell_of(listed)] = CELL_RELEASING;
          end
        end
        if (list_partial) desc_cells_d[list_idx] = desc_cells_q[list_idx] - list_num_cells;
      end

      // enqueues and drops take the cells the ingress wrote
      if (ing_cbuf_drop_valid && cbuf_ing_drop_ready) begin
        for (int number = 0; number < MAX_TLP_CELLS; number++) begin
          if (TLP_CELL_CNT_W'(number) < ing_cbuf_drop_num_cells) begin
            cell_state_d[cell_of(ing_cbuf_drop_cells[number])] = CELL_RELEASING;
          end
        end
      end

      // a pop takes the oldest descriptor of a live queue
      if (client_read) begin
        assert (int'(pop_idx) < DESCS);
        assert (in_list(desc_state_q[pop_idx], desc_queue_q[pop_idx], DESC_QUEUED, pop_queue));
        for (int other = 0; other < DESCS; other++) begin
          if (in_list(desc_state_q[other], desc_queue_q[other], DESC_QUEUED, pop_queue)) begin
            assert (!older_q[other][pop_idx]);
          end
        end
        desc_state_d[pop_idx] = DESC_CLIENT;
        desc_client_d[pop_idx] = pop_client;
        desc_delivered_d[pop_idx] = 1'b0;
      end

      // the walk takes the oldest descriptor of a list it detached
      if (walk_valid) begin
        queue_t walk_queue;
        walk_queue = '0;
        for (int queue = 0; queue < NUM_QUEUES; queue++) begin
          if (walk_hit[queue]) walk_queue = queue_t'(queue);
        end
        assert (walk_hit != '0 && (walk_hit & (walk_hit - 1'b1)) == '0);
        assert (int'(walk_idx) < DESCS);
        assert (in_list(desc_state_q[walk_idx], desc_queue_q[walk_idx], DESC_DETACHED, walk_queue));
        for (int other = 0; other < DESCS; other++) begin
          if (in_list(desc_state_q[other], desc_queue_q[other], DESC_DETACHED, walk_queue)) begin
            assert (!older_q[other][walk_idx]);
          end
        end
        desc_state_d[walk_idx] = DESC_WALKED;
      end
      if (walk_answer) begin
        assert (int'(walk_answer_idx) < DESCS);
        assert (desc_state_q[walk_answer_idx] == DESC_WALKED);
        desc_state_d[walk_answer_idx] = DESC_ANSWERED;
      end

      // an answer that finds the local queue closed is freed instead
      if (answer_drop) begin
        assert (int'(answer_drop_idx) < DESCS);
        assert (desc_state_q[answer_drop_idx] == DESC_ANSWERED);
        desc_state_d[answer_drop_idx] = DESC_FREEING;
        desc_bare_d[answer_drop_idx] = 1'b0;
      end
      if (relink_drop) begin
        assert (int'(relink_drop_idx) < DESCS);
        assert (desc_state_q[relink_drop_idx] == DESC_ANSWERED);
        desc_state_d[relink_drop_idx] = DESC_FREEING;
        desc_bare_d[relink_drop_idx] = 1'b0;
      end

      // an index goes back to the free list once, from the source that freed it, and owns no cell then
      for (int source = 0; source < FREE_SOURCES; source++) begin
        if (desc_push[source]) begin
          kntb_desc_idx_t desc;
          desc = desc_push_idx[source];
          assert (int'(desc) < DESCS);
          if (source == INTERNAL_FREE) begin
            assert (desc_state_d[desc] inside {DESC_FREEING, DESC_WALKED});
          end else begin
            assert (desc_state_d[desc] == DESC_FREEING && desc_bare_d[desc]);
            assert (desc_client_q[desc] == kntb_port_t'(source));
          end
          for (int entry = 0; entry < CELLS; entry++) begin
            assert (!(cell_state_d[entry] == CELL_OWNED && cell_owner_d[entry] == desc));
          end
          desc_state_d[desc] = DESC_FREE;
          desc_partial_d[desc] = 1'b0;
          pushes = pushes + 3'd1;
        end
      end

      // a taken index is free
      if (desc_take) begin
        assert (int'(desc_take_idx) < DESCS);
        assert (desc_state_q[desc_take_idx] == DESC_FREE);
        assert (cbuf_ing_enq_idx == desc_take_idx);
        desc_state_d[desc_take_idx] = (ing_cbuf_enq_op == ENQ_HOLD) ? DESC_HELD : DESC_ENQUEUED;
        desc_queue_d[desc_take_idx] = queue_of(ing_cbuf_enq_dest,
            (ing_cbuf_enq_op == ENQ_QUEUE) ? ing_cbuf_enq_class : CLS_CPL);
        desc_partial_d[desc_take_idx] = 1'b0;
        desc_lead_d[desc_take_idx] = '0;
        desc_cells_d[desc_take_idx] = '0;
        if (ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD} && ing_cbuf_enq_dest != kntb_port_t'(PORT)) begin
          desc_cells_d[desc_take_idx] = cells_of(ing_cbuf_enq_desc);
          for (int number = 0; number < MAX_TLP_CELLS; number++) begin
            if (TLP_CELL_CNT_W'(number) < cells_of(ing_cbuf_enq_desc)) begin
              cell_state_d[cell_of(ing_cbuf_enq_desc.cells[number])] = CELL_OWNED;
              cell_owner_d[cell_of(ing_cbuf_enq_desc.cells[number])] = desc_take_idx;
              cell_position_d[cell_of(ing_cbuf_enq_desc.cells[number])] = 3'(number);
              cell_asked_d[cell_of(ing_cbuf_enq_desc.cells[number])] = 1'b0;
            end
          end
        end
      end

      // held descriptors are linked or freed by name
      if (ing_cbuf_enq_valid && cbuf_ing_enq_ready && ing_cbuf_enq_op == ENQ_LINK) begin
        desc_state_d[ing_cbuf_enq_link_idx] = DESC_ENQUEUED;
        desc_queue_d[ing_cbuf_enq_link_idx] = queue_of(ing_cbuf_enq_dest, CLS_CPL);
      end
      if (ing_cbuf_enq_valid && cbuf_ing_enq_ready && ing_cbuf_enq_op == ENQ_FREE) begin
        desc_state_d[ing_cbuf_enq_link_idx] = DESC_FREEING;
        desc_bare_d[ing_cbuf_enq_link_idx] = 1'b0;
      end

      // a link appends to the live queue, or to the detached list of a closed one
      if (link_fire) begin
        desc_state_e joined;
        assert (int'(link_idx) < DESCS);
        if (relink_fire) begin
          assert (desc_state_q[link_idx] == DESC_ANSWERED);
          assert (int'(link_queue) == LOCAL_QUEUE && !link_join);
        end else begin
          assert (desc_state_q[link_idx] == DESC_ENQUEUED && desc_queue_q[link_idx] == link_queue);
        end
        joined = link_join ? DESC_DETACHED : DESC_QUEUED;
        for (int other = 0; other < DESCS; other++) begin
          if (in_list(desc_state_d[other], desc_queue_d[other], joined, link_queue)) begin
            older_d[other][link_idx] = 1'b1;
          end
          older_d[link_idx][other] = 1'b0;
        end
        desc_state_d[link_idx] = joined;
        desc_queue_d[link_idx] = link_queue;
      end

      // a detached queue goes behind what the walk still holds of it
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (detach[queue]) begin
          for (int live = 0; live < DESCS; live++) begin
            if (in_list(desc_state_d[live], desc_queue_d[live], DESC_QUEUED, queue_t'(queue))) begin
              for (int held = 0; held < DESCS; held++) begin
                if (in_list(desc_state_d[held], desc_queue_d[held], DESC_DETACHED, queue_t'(queue))) begin
                  older_d[held][live] = 1'b1;
                  older_d[live][held] = 1'b0;
                end
              end
            end
          end
          for (int live = 0; live < DESCS; live++) begin
            if (in_list(desc_state_d[live], desc_queue_d[live], DESC_QUEUED, queue_t'(queue))) begin
              desc_state_d[live] = DESC_DETACHED;
            end
          end
        end
      end

      // the answer of a pop goes to the client that was granted it, once
      for (int client = 0; client < NUM_PORTS; client++) begin
        if (cbuf_egr_desc_valid[client] && !cbuf_egr_desc_empty[client]) begin
          kntb_desc_idx_t desc;
          desc = cbuf_egr_desc_idx[client];
          assert (int'(desc) < DESCS);
          assert (desc_state_q[desc] == DESC_CLIENT && desc_client_q[desc] == kntb_port_t'(client));
          assert (!desc_delivered_q[desc]);
          assert (cbuf_egr_desc_class[client] == class_of(desc_queue_q[desc]));
          desc_delivered_d[desc] = 1'b1;
        end
      end

      // client reads and frees
      for (int client = 0; client < NUM_PORTS; client++) begin
        if (egr_cbuf_rd_valid[client] && !egr_cbuf_rd_keep[client]) begin
          cell_asked_d[cell_of(egr_cbuf_rd_ptr[client])] = 1'b1;
        end
        if (egr_cbuf_free_valid[client]) begin
          kntb_desc_idx_t desc;
          desc = egr_cbuf_free_idx[client];
          if (egr_cbuf_free_answer[client]) begin
            desc_state_d[desc] = DESC_ANSWERED;
          end else if (egr_cbuf_free_cells[client]) begin
            desc_state_d[desc] = DESC_FREEING;
            desc_bare_d[desc] = 1'b0;
          end else if (egr_cbuf_free_lead[client] != '0) begin
            desc_partial_d[desc] = 1'b1;
            desc_lead_d[desc] = egr_cbuf_free_lead[client];
          end else begin
            desc_state_d[desc] = DESC_FREEING;
            desc_bare_d[desc] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < CELLS; entry++) begin
        cell_state_q[entry] <= CELL_FREE;
        cell_owner_q[entry] <= '0;
        cell_position_q[entry] <= '0;
      end
      cell_asked_q <= '0;
      for (int desc = 0; desc < DESCS; desc++) begin
        desc_state_q[desc] <= DESC_FREE;
        desc_queue_q[desc] <= '0;
        desc_client_q[desc] <= '0;
        desc_lead_q[desc] <= '0;
        desc_cells_q[desc] <= '0;
      end
      desc_delivered_q <= '0;
      desc_bare_q <= '0;
      desc_partial_q <= '0;
      older_q <= '0;
      pushing_q <= '0;
    end else begin
      cell_state_q <= cell_state_d;
      cell_owner_q <= cell_owner_d;
      cell_position_q <= cell_position_d;
      cell_asked_q <= cell_asked_d;
      desc_state_q <= desc_state_d;
      desc_queue_q <= desc_queue_d;
      desc_client_q <= desc_client_d;
      desc_delivered_q <= desc_delivered_d;
      desc_bare_q <= desc_bare_d;
      desc_partial_q <= desc_partial_d;
      desc_lead_q <= desc_lead_d;
      desc_cells_q <= desc_cells_d;
      older_q <= older_d;
      pushing_q <= pushes;
    end
  end

  // client slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int client = 0; client < NUM_PORTS; client++) begin
        pop_slots_q[client] <= ($clog2(CBUF_POP_SLOTS + 1))'(CBUF_POP_SLOTS);
      end
      read_count_q <= '0;
      read_head_q <= '0;
    end else begin
      for (int client = 0; client < NUM_PORTS; client++) begin
        pop_slots_q[client] <= pop_slots_q[client] - ($clog2(CBUF_POP_SLOTS + 1))'(egr_cbuf_pop_valid[client])
            + ($clog2(CBUF_POP_SLOTS + 1))'(cbuf_egr_pop_credit[client]);
        read_count_q[client] <= read_count_q[client] + ($clog2(CBUF_RD_SLOTS + 1))'(egr_cbuf_rd_valid[client])
            - ($clog2(CBUF_RD_SLOTS + 1))'(cbuf_egr_rd_credit[client]);
        if (cbuf_egr_rd_credit[client]) read_head_q[client] <= read_head_q[client] + RD_FIFO_W'(1);
        if (egr_cbuf_rd_valid[client]) begin
          read_cell_q[client][RD_FIFO_W'(int'(read_head_q[client]) + int'(read_count_q[client]))] <=
              3'(cell_of(egr_cbuf_rd_ptr[client]));
        end
      end
    end
  end

  // containment state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      purge_owed_q <= '0;
      purge_fence_q <= '0;
      purged_q <= '0;
      unavail_q <= '0;
    end else begin
      unavail_q <= ctn_unavail;
      for (int port = 0; port < NUM_PORTS; port++) begin
        purge_owed_q[port] <= purge_owed_q[port] + 2'(ctn_purge[port]) - 2'(cbuf_ctn_purge_done[port]);
        if (ctn_purge[port]) begin
          purge_fence_q[port] <= ctn_purge_fence[port];
          purged_q[port] <= 1'b1;
        end else if (!ctn_unavail[port]) begin
          purged_q[port] <= 1'b0;
        end
      end
    end
  end

  // the buffer agrees with the shadow in every cycle: live queues, counts and answers owed
  always_comb begin
    if (rst_n && descs_ready) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        logic any;
        any = 1'b0;
        for (int desc = 0; desc < DESCS; desc++) begin
          if (in_list(desc_state_q[desc], desc_queue_q[desc], DESC_QUEUED, queue_t'(queue))) begin
            logic first;
            logic last;
            any = 1'b1;
            first = 1'b1;
            last = 1'b1;
            for (int other = 0; other < DESCS; other++) begin
              if (in_list(desc_state_q[other], desc_queue_q[other], DESC_QUEUED, queue_t'(queue))) begin
                first &= !older_q[other][desc];
                last &= !older_q[desc][other];
              end
            end
            if (first) assert (queue_head[queue] == kntb_desc_idx_t'(desc));
            if (last) assert (queue_tail[queue] == kntb_desc_idx_t'(desc));
          end
        end
        assert (queue_nonempty[queue] == any);
      end
      begin
        logic [2:0] held;
        held = '0;
        for (int desc = 0; desc < DESCS; desc++) held = held + 3'(desc_state_q[desc] != DESC_FREE);
        assert (DESC_CNT_W'(held) + desc_free_count + DESC_CNT_W'(pushing_q) == DESC_CNT_W'(DESCS));
      end
    end
    if (rst_n && cells_ready) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic [COUNT_W-1:0] used;
        used = '0;
        for (int row = 0; row < ROWS; row++) used = used + COUNT_W'(cell_state_q[bank*ROWS+row] != CELL_FREE);
        assert (CELL_CNT_W'(used) + bank_free_count[bank] == CELL_CNT_W'(ROWS));
      end
    end
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (cbuf_ctn_purge_done[port]) assert (purge_owed_q[port] != '0);
      end
    end
  end

  // reach: a live queue of two descriptors detached and walked, and its purge answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detached_pair_q <= 1'b0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        logic [2:0] live;
        live = '0;
        for (int desc = 0; desc < DESCS; desc++) begin
          live = live + 3'(in_list(desc_state_q[desc], desc_queue_q[desc], DESC_QUEUED, queue_t'(queue)));
        end
        if (detach[queue] && live >= 3'd2) detached_pair_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walked_pair_q <= 1'b0;
    end else if (walk_valid) begin
      logic [2:0] listed;
      listed = '0;
      for (int desc = 0; desc < DESCS; desc++) begin
        listed = listed + 3'(desc_state_q[desc] == DESC_DETACHED && (walk_hit[desc_queue_q[desc]]));
      end
      if (listed >= 3'd2) walked_pair_q <= 1'b1;
    end
  end

`ifdef REACH
  // The reach run drives enqueues and purges alone, to find its trace quickly. The events run keeps
  // every input free.
  always_comb begin
    assume (ing_cbuf_cell_wr_valid == '0 && !ing_cbuf_drop_valid);
    assume (egr_cbuf_pop_valid == '0 && egr_cbuf_rd_valid == '0 && egr_cbuf_free_valid == '0);
    if (ing_cbuf_enq_valid) assume (ing_cbuf_enq_op == ENQ_QUEUE);
    if (rst_n) begin
      cover (walked_pair_q && walk_valid);
      cover (detached_pair_q && walked_pair_q && walk_valid);
      cover (detached_pair_q && walked_pair_q && cbuf_ctn_purge_done != '0);
    end
  end
`else
  // a pop answered to its client, and a walked descriptor freed, with every input free
  always_comb begin
    if (rst_n) begin
      cover ((cbuf_egr_desc_valid & ~cbuf_egr_desc_empty) != '0);
      cover (desc_push[INTERNAL_FREE] && desc_state_q[desc_push_idx[INTERNAL_FREE]] == DESC_WALKED);
    end
  end
`endif

endmodule

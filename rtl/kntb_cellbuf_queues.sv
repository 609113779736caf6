module kntb_cellbuf_queues
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned WQ_DEPTH = 8,
    localparam int unsigned POP_COUNT_W = $clog2(CBUF_POP_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // enqueue operations from the ingress, in lookup order
    input logic ing_cbuf_enq_valid,
    output logic cbuf_ing_enq_ready,
    input kntb_enq_op_e ing_cbuf_enq_op,
    input kntb_port_t ing_cbuf_enq_dest,
    input kntb_class_e ing_cbuf_enq_class,
    input kntb_desc_t ing_cbuf_enq_desc,
    input kntb_desc_idx_t ing_cbuf_enq_link_idx,
    output kntb_desc_idx_t cbuf_ing_enq_idx,
    output logic cbuf_ing_synth_ready,

    // cell writes still in the write queue
    input logic [WQ_DEPTH-1:0] wq_valid_next,
    input logic [WQ_DEPTH-1:0] wq_pop,

    // client link: pops, descriptor returns and frees
    input logic [NUM_PORTS-1:0] egr_cbuf_pop_valid,
    input kntb_class_e [NUM_PORTS-1:0] egr_cbuf_pop_class,
    output logic [NUM_PORTS-1:0] cbuf_egr_pop_credit,
    output logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
    output logic [NUM_PORTS-1:0] cbuf_egr_desc_empty,
    output kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class,
    output kntb_desc_idx_t [NUM_PORTS-1:0] cbuf_egr_desc_idx,
    output kntb_desc_t [NUM_PORTS-1:0] cbuf_egr_desc,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
    input kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
    input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead,

    // purge
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    input logic [NUM_PORTS-1:0] ctn_unavail,
    output logic [NUM_PORTS-1:0] cbuf_ctn_purge_done,
    output logic [NUM_PORTS-1:0] cbuf_egr_purged_posted,
    output logic walk_bar0_free,
    output logic enq_busy,

    // cells of descriptors freed inside the buffer, one list at a time, and
    // apart from them those of ENQ_FREE
    output logic list_valid,
    output logic list_side,
    output logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] list_cells,
    output logic [TLP_CELL_CNT_W-1:0] list_num_cells,
    output logic [TLP_CELL_CNT_W-1:0] list_first,
    output logic list_partial,
    output kntb_desc_idx_t list_idx,
    input logic list_free,
    input logic side_list_free,
    input logic list_busy,

    // header ends for the credit accounting
    output logic header_end,
    output logic header_queued,

    // charges released by descriptor frees, two cycles after the free
    output logic [FREE_SOURCES-1:0] release_valid,
    output logic [FREE_SOURCES-1:0] release_desc,
    output kntb_class_e [FREE_SOURCES-1:0] release_credit_class,
    output logic [FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] release_cells,
    output kntb_port_t [FREE_SOURCES-1:0] release_dest,
    output kntb_class_e [FREE_SOURCES-1:0] release_queue_class,
    output logic [FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] split_release_cells,

    // built-completion descriptors freed, with release_dest, and those discarded on entry
    output logic [FREE_SOURCES-1:0] synth_release,
    output logic [NUM_PORTS-1:0] synth_discarded,

    // view for the bound checker
    output logic [NUM_PORTS-1:0][POP_COUNT_W-1:0] pop_held,
    output logic [NUM_PORTS-1:0] pop_grant,
    output logic pop_on_nonempty,
    output logic pop_stalled,
    output logic relink_fire,
    output logic purge_busy,
    output logic [$clog2(SYNTH_DESCS+1)-1:0] synth_held,

    output logic [DESC_CNT_W-1:0] desc_free_count,
    output logic desc_take,
    output kntb_desc_idx_t desc_take_idx,
    output logic [FREE_SOURCES-1:0] desc_push,
    output kntb_desc_idx_t [FREE_SOURCES-1:0] desc_push_idx,
    output logic desc_corrected,
    output logic desc_uncorrectable
);

  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned QUEUE_W = $clog2(NUM_QUEUES);
  // the queue flags shared with the purge walk are padded to a power of two,
  // and their slots above NUM_QUEUES stay clear
  localparam int unsigned QUEUE_SLOTS = 1 << QUEUE_W;
  localparam int unsigned DESC_BITS = $bits(kntb_desc_t);
  localparam int unsigned DESC_CODE_W = DESC_BITS + kntb_secded_pkg::secded_hamming_w(
      DESC_BITS
  ) + 1;
  localparam int unsigned SYNTH_W = $clog2(SYNTH_DESCS + 1);
  localparam int unsigned FREE_CNT_W = $clog2(FREE_SOURCES + 1);

  typedef logic [QUEUE_W-1:0] queue_t;

  // a descriptor of the local queue gave its payload cells back when it was
  // enqueued, though it stays charged for them
  function automatic logic holds_cells(input logic [TLP_CELL_CNT_W-1:0] cells,
                                       input kntb_port_t dest);
    return cells != '0 && dest != kntb_port_t'(PORT);
  endfunction

  function automatic queue_t queue_of(input kntb_port_t dest, input kntb_class_e queue_class);
    return queue_t'(int'(dest) * NUM_CLASSES + int'(queue_class));
  endfunction

  localparam queue_t LOCAL_QUEUE = queue_t'(PORT * NUM_CLASSES + int'(LOCAL_QUEUE_CLASS));

  // descriptor indexes
  logic take;
  kntb_desc_idx_t take_idx;
  logic [DESC_CNT_W-1:0] free_count;
  logic [FREE_SOURCES-1:0] free_push;
  kntb_desc_idx_t [FREE_SOURCES-1:0] free_push_idx;

  kntb_cellbuf_desc_free u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .take      (take),
      .head_idx  (take_idx),
      .push_valid(free_push),
      .push_idx  (free_push_idx),
      .free_count(free_count)
  );

  // Client frees are registered on entry and pushed one cycle later. A free
  // with answer set is not pushed but linked into the local queue, and a free
  // with cells is pushed once its cell list has been read. A partial free
  // (lead set) frees the leading cells once the cell list has been read and
  // leaves the descriptor held.
  logic [NUM_PORTS-1:0] free_valid_f1;
  logic [NUM_PORTS-1:0] free_answer_f1;
  logic [NUM_PORTS-1:0] free_cells_f1;
  logic [NUM_PORTS-1:0] free_part_f1;
  logic [NUM_PORTS-1:0] free_bare_f1;
  logic [NUM_DESCS-1:0] part_open;
  kntb_desc_idx_t [NUM_PORTS-1:0] free_idx_f1;
  logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] free_lead_f1;
  logic p1_part;
  kntb_desc_idx_t p1_idx;
  logic internal_free;
  kntb_desc_idx_t internal_free_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_f1  <= '0;
      free_answer_f1 <= '0;
      free_cells_f1  <= '0;
      free_part_f1   <= '0;
    end else begin
      free_valid_f1  <= egr_cbuf_free_valid;
      free_answer_f1 <= egr_cbuf_free_valid & egr_cbuf_free_answer;
      free_cells_f1  <= egr_cbuf_free_valid & ~egr_cbuf_free_answer & egr_cbuf_free_cells;
      for (int client = 0; client < NUM_PORTS; client++) begin
        free_part_f1[client] <= egr_cbuf_free_valid[client] && !egr_cbuf_free_answer[client]
            && !egr_cbuf_free_cells[client] && egr_cbuf_free_lead[client] != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_free_valid[client]) begin
        free_idx_f1[client]  <= egr_cbuf_free_idx[client];
        free_lead_f1[client] <= egr_cbuf_free_lead[client];
      end
    end
  end

  always_comb begin
    for (int client = 0; client < NUM_PORTS; client++) begin
      free_bare_f1[client] = free_valid_f1[client] && !free_answer_f1[client]
          && !free_cells_f1[client] && !free_part_f1[client] && part_open[free_idx_f1[client]];
      free_push[client] = free_valid_f1[client] && !free_answer_f1[client]
          && !free_cells_f1[client] && !free_part_f1[client] && !part_open[free_idx_f1[client]];
      free_push_idx[client] = free_idx_f1[client];
    end
    free_push[INTERNAL_FREE] = internal_free;
    free_push_idx[INTERNAL_FREE] = internal_free_idx;
  end

  // enqueue stage 1 takes a descriptor index, stage 2 waits for older cell
  // writes and then writes the store, links, or reads the cells to free
  logic e1_valid;
  kntb_enq_op_e e1_op;
  kntb_port_t e1_dest;
  kntb_class_e e1_class;
  kntb_desc_t e1_desc;
  kntb_desc_idx_t e1_idx;
  logic e1_advance;
  logic [DESC_CODE_W-1:0] e1_code;

  logic e2_valid;
  kntb_enq_op_e e2_op;
  kntb_port_t e2_dest;
  kntb_class_e e2_class;
  logic [DESC_CODE_W-1:0] e2_code;
  kntb_desc_idx_t e2_idx;
  logic [WQ_DEPTH-1:0] e2_wait_mask;
  logic e2_cells_written;
  logic e2_links;
  logic e2_writes;
  logic e2_reads;
  logic e2_port_free;
  logic e2_advance;
  queue_t e2_queue;
  logic [QUEUE_SLOTS-1:0] join_wait;

  logic enq_fire;
  logic enq_load;
  logic enq_takes;
  logic [NUM_PORTS-1:0] unavail_q;
  logic synth_discard;
  logic synth_ready_q;
  logic side_read;
  logic walk_valid;
  logic p1_walk;
  logic list_path_free;
  logic side_path_free;

  kntb_secded_enc #(
      .DATA_W(DESC_BITS)
  ) u_desc_enc (
      .data    (e1_desc),
      .codeword(e1_code)
  );

  assign enq_takes = ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD, ENQ_SYNTH};
  assign e2_cells_written = (e2_wait_mask & ~wq_pop) == '0;
  assign e2_links = e2_op inside {ENQ_QUEUE, ENQ_LINK, ENQ_SYNTH};
  assign e2_writes = e2_op inside {ENQ_QUEUE, ENQ_HOLD, ENQ_SYNTH};
  assign e2_reads = e2_op == ENQ_FREE;
  // A relink takes the link port first. An ENQ_FREE has a cell list of its own and takes the read
  // port in the cycles that the purge walk leaves while it waits for its own list, so the tracker
  // operations behind it do not wait for the whole walk.
  assign e2_port_free = e2_links ? !relink_fire && !join_wait[e2_queue]
      : e2_reads ? side_path_free && !walk_valid && !p1_walk : 1'b1;
  assign e2_advance = e2_valid && e2_cells_written && e2_port_free;
  assign side_read = e2_advance && e2_reads;
  assign e1_advance = e1_valid && (!e2_valid || e2_advance);
  // A built completion toward a port that has become unavailable is taken and
  // discarded at once. It may have waited here for many cycles behind a free
  // that yields the store to a purge walk.
  assign synth_discard = ing_cbuf_enq_op == ENQ_SYNTH && unavail_q[ing_cbuf_enq_dest];
  assign cbuf_ing_enq_ready = init_done && (synth_discard || ((!e1_valid || e1_advance)
      && (!enq_takes || free_count != '0)
      && (ing_cbuf_enq_op != ENQ_SYNTH || synth_ready_q)));
  assign enq_fire = ing_cbuf_enq_valid && cbuf_ing_enq_ready;
  assign enq_load = enq_fire && !synth_discard;
  assign take = enq_load && enq_takes;
  assign cbuf_ing_enq_idx = take_idx;
  assign header_end = enq_fire && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD};
  assign enq_busy = ing_cbuf_enq_valid || e1_valid || e2_valid;
  assign header_queued = ing_cbuf_enq_op == ENQ_QUEUE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
      e2_wait_mask <= '0;
    end else begin
      if (enq_load) begin
        e1_valid <= 1'b1;
      end else if (e1_advance) begin
        e1_valid <= 1'b0;
      end
      if (e1_advance) begin
        e2_valid <= 1'b1;
        e2_wait_mask <= wq_valid_next;
      end else begin
        if (e2_advance) begin
          e2_valid <= 1'b0;
        end
        e2_wait_mask <= e2_wait_mask & ~wq_pop;
      end
    end
  end

  // held descriptors are linked and freed by the index the ingress names
  always_ff @(posedge clk) begin
    if (enq_load) begin
      e1_op    <= ing_cbuf_enq_op;
      e1_dest  <= ing_cbuf_enq_dest;
      e1_class <= ing_cbuf_enq_class;
      e1_desc  <= ing_cbuf_enq_desc;
      e1_idx   <= enq_takes ? take_idx : ing_cbuf_enq_link_idx;
    end
    if (e1_advance) begin
      e2_op    <= e1_op;
      e2_dest  <= e1_dest;
      e2_class <= e1_class;
      e2_code  <= e1_code;
      e2_idx   <= e1_idx;
    end
  end

  // descriptors for built completions, kept apart from the credited ones
  logic [SYNTH_W-1:0] synth_held_q;
  logic [SYNTH_W-1:0] synth_held_next;
  logic [FREE_CNT_W-1:0] synth_released;
  logic [FREE_SOURCES-1:0] synth_release_q;

  always_comb begin
    synth_released = '0;
    for (int source = 0; source < FREE_SOURCES; source++) begin
      synth_released = synth_released + FREE_CNT_W'(synth_release_q[source]);
    end
    synth_held_next = synth_held_q + SYNTH_W'(take && ing_cbuf_enq_op == ENQ_SYNTH)
        - SYNTH_W'(synth_released);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synth_held_q  <= '0;
      synth_ready_q <= 1'b0;
    end else begin
      synth_held_q  <= synth_held_next;
      synth_ready_q <= init_done && synth_held_next < SYNTH_W'(SYNTH_DESCS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unavail_q <= '0;
    end else begin
      unavail_q <= ctn_unavail;
    end
  end

  assign cbuf_ing_synth_ready = synth_ready_q;
  assign synth_held = synth_held_q;
  assign synth_release = synth_release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synth_discarded <= '0;
    end else begin
      synth_discarded <= NUM_PORTS'(enq_fire && synth_discard) << ing_cbuf_enq_dest;
    end
  end

  // Links still to be made toward each port from the enqueue port and stages.
  // Such a link was decided before its port became unavailable, and the purge
  // of that port is not answered until it has joined the walk.
  logic [NUM_PORTS-1:0] enq_toward;
  logic [NUM_PORTS-1:0] enq_toward_q;

  always_comb begin
    enq_toward = '0;
    if (ing_cbuf_enq_valid && ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_LINK, ENQ_SYNTH}
        && !synth_discard) begin
      enq_toward[ing_cbuf_enq_dest] = 1'b1;
    end
    if (e1_valid && e1_op inside {ENQ_QUEUE, ENQ_LINK, ENQ_SYNTH}) begin
      enq_toward[e1_dest] = 1'b1;
    end
    if (e2_valid && e2_links) begin
      enq_toward[e2_dest] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_toward_q <= '0;
    end else begin
      enq_toward_q <= enq_toward;
    end
  end

  // descriptor metadata and charge releases
  logic [TLP_CELL_CNT_W-1:0] p1_cells;
  kntb_port_t p1_dest;
  logic [TLP_CELL_CNT_W-1:0] p1_lead;

  kntb_cellbuf_release u_release (
      .clk                 (clk),
      .rst_n               (rst_n),
      .e1_advance          (e1_advance),
      .e1_op               (e1_op),
      .e1_idx              (e1_idx),
      .e1_dest             (e1_dest),
      .e1_class            (e1_class),
      .e1_tlp_type         (e1_desc.tlp_type),
      .e1_length           (e1_desc.length),
      .free_part_f1        (free_part_f1),
      .free_idx_f1         (free_idx_f1),
      .free_lead_f1        (free_lead_f1),
      .p1_part             (p1_part),
      .p1_idx              (p1_idx),
      .free_push           (free_push),
      .free_push_idx       (free_push_idx),
      .p1_cells            (p1_cells),
      .p1_dest             (p1_dest),
      .p1_lead             (p1_lead),
      .release_valid       (release_valid),
      .release_desc        (release_desc),
      .release_credit_class(release_credit_class),
      .release_cells       (release_cells),
      .release_dest        (release_dest),
      .release_queue_class (release_queue_class),
      .split_release_cells (split_release_cells),
      .synth_release       (synth_release_q)
  );

  // answered descriptors and client frees with cells, waiting for a port
  kntb_desc_idx_t relink_idx;
  logic local_closed;
  logic drop_busy;
  logic answer_found;
  logic [NUM_DESCS-1:0] reject;
  logic walk_answer;
  kntb_desc_idx_t walk_answer_idx;
  logic cells_valid;
  kntb_desc_idx_t cells_idx;
  logic cells_read;
  logic cells_part;
  logic cells_bare;

  kntb_cellbuf_pending u_pending (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_answer_f1 (free_answer_f1),
      .free_cells_f1  (free_cells_f1),
      .free_part_f1   (free_part_f1),
      .free_bare_f1   (free_bare_f1),
      .free_idx_f1    (free_idx_f1),
      .walk_answer    (walk_answer),
      .walk_answer_idx(walk_answer_idx),
      .take           (take),
      .take_idx       (take_idx),
      .local_closed   (local_closed),
      .relink_fire    (relink_fire),
      .relink_idx     (relink_idx),
      .answer_found   (answer_found),
      .reject         (reject),
      .cells_read     (cells_read),
      .cells_valid    (cells_valid),
      .cells_idx      (cells_idx),
      .cells_part     (cells_part),
      .cells_bare     (cells_bare),
      .p1_part        (p1_part),
      .p1_idx         (p1_idx),
      .part_open      (part_open),
      .drop_busy      (drop_busy)
  );

  // queue lists and pop arbitration
  logic [QUEUE_SLOTS-1:0] nonempty_q;
  kntb_desc_idx_t head_q[NUM_QUEUES];
  kntb_desc_idx_t tail_q[NUM_QUEUES];
  logic pop_valid;
  kntb_port_t pop_client;
  kntb_class_e pop_class;
  logic pop_read;
  logic client_read;
  queue_t pop_queue;
  kntb_desc_idx_t pop_idx;
  logic link_error;

  // purge walk over the queues it detached
  logic walk_answer_reads;
  logic [QUEUE_SLOTS-1:0] walk_hit;
  kntb_desc_idx_t walk_idx;
  logic [QUEUE_SLOTS-1:0] detach;
  logic pop_hold;
  kntb_desc_idx_t walk_link_idx;
  logic walk_link_read;
  kntb_desc_idx_t walk_link;
  logic [QUEUE_SLOTS-1:0] link_hit;
  logic internal_busy;
  logic p1_side;
  logic p1_cells_read;
  logic link_fire;
  logic link_valid;
  queue_t link_queue;
  kntb_desc_idx_t link_idx;
  logic [QUEUE_SLOTS-1:0] closed;
  logic link_join;
  logic [QUEUE_SLOTS-1:0] join_hit;
  logic join_append;
  kntb_desc_idx_t join_tail;

  assign internal_busy = p1_walk || p1_side || p1_cells_read || list_busy || answer_found
      || relink_fire || drop_busy;

  always_comb begin
    link_hit = '0;
    link_hit[link_queue] = link_fire;
  end

  // An enqueue link into a closed queue goes to the purge walk. It is found
  // apart from e2_advance, which hangs on the walk for reads, because the walk
  // yields to a link into the list it is on.
  assign e2_queue = queue_of(e2_dest, (e2_op == ENQ_QUEUE) ? e2_class : CLS_CPL);
  assign link_join = e2_valid && e2_links && e2_cells_written && !relink_fire && closed[e2_queue]
      && !join_wait[e2_queue];

  always_comb begin
    join_hit = '0;
    join_hit[e2_queue] = link_join;
  end

  // link of this cycle
  assign link_fire  = relink_fire || (e2_advance && e2_links);
  assign link_valid = link_fire && !link_join;
  assign link_queue = relink_fire ? LOCAL_QUEUE : e2_queue;
  assign link_idx   = relink_fire ? relink_idx : e2_idx;

  kntb_cellbuf_purge #(
      .PORT       (PORT),
      .QUEUE_SLOTS(QUEUE_SLOTS)
  ) u_purge (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctn_purge          (ctn_purge),
      .ctn_purge_fence    (ctn_purge_fence),
      .cbuf_ctn_purge_done(cbuf_ctn_purge_done),
      .port_unavail       (unavail_q),
      .queue_nonempty     (nonempty_q),
      .queue_head         (head_q),
      .queue_tail         (tail_q),
      .link_valid         (link_fire),
      .link_hit           (link_hit),
      .link_idx           (link_idx),
      .list_free          (list_path_free),
      .internal_busy      (internal_busy),
      .enq_pending        (enq_toward_q),
      .closed             (closed),
      .join_hit           (join_hit),
      .join_idx           (e2_idx),
      .join_append        (join_append),
      .join_tail          (join_tail),
      .join_wait          (join_wait),
      .detach             (detach),
      .pop_hold           (pop_hold),
      .walk_valid         (walk_valid),
      .walk_hit           (walk_hit),
      .walk_idx           (walk_idx),
      .walk_answer_reads  (walk_answer_reads),
      .walk_link_idx      (walk_link_idx),
      .walk_link_read     (walk_link_read),
      .walk_link          (walk_link),
      .local_closed       (local_closed),
      .busy               (purge_busy)
  );

  assign cells_read = cells_valid && !walk_valid && list_path_free && !side_read;

  kntb_cellbuf_lists #(
      .QUEUE_SLOTS(QUEUE_SLOTS)
  ) u_lists (
      .clk                  (clk),
      .rst_n                (rst_n),
      .egr_cbuf_pop_valid   (egr_cbuf_pop_valid),
      .egr_cbuf_pop_class   (egr_cbuf_pop_class),
      .cbuf_egr_pop_credit  (cbuf_egr_pop_credit),
      .cbuf_egr_voq_nonempty(cbuf_egr_voq_nonempty),
      .pop_held             (pop_held),
      .pop_grant            (pop_grant),
      .walk_valid           (walk_valid),
      .walk_hit             (walk_hit),
      .walk_idx             (walk_idx),
      .side_read            (side_read),
      .cells_read           (cells_read),
      .pop_hold             (pop_hold),
      .pop_valid            (pop_valid),
      .pop_client           (pop_client),
      .pop_class            (pop_class),
      .pop_read             (pop_read),
      .client_read          (client_read),
      .pop_queue            (pop_queue),
      .pop_idx              (pop_idx),
      .link_valid           (link_valid),
      .link_queue           (link_queue),
      .link_idx             (link_idx),
      .detach               (detach),
      .join_append          (join_append),
      .join_tail            (join_tail),
      .walk_link_idx        (walk_link_idx),
      .walk_link_read       (walk_link_read),
      .walk_link            (walk_link),
      .link_error           (link_error),
      .queue_nonempty       (nonempty_q),
      .queue_head           (head_q),
      .queue_tail           (tail_q)
  );

  assign pop_on_nonempty = client_read;
  assign pop_stalled = walk_valid || side_read || cells_read || pop_hold;

  // descriptor store
  logic [DESC_RAM_W-1:0] store_rd_data;

  kntb_ram_1r1w #(
      .DEPTH(NUM_DESCS),
      .WIDTH(DESC_RAM_W)
  ) u_store (
      .clk    (clk),
      .rd_en  (pop_read || side_read || cells_read),
      .rd_addr(side_read ? e2_idx : cells_read ? cells_idx : pop_idx),
      .rd_data(store_rd_data),
      .wr_en  (e2_advance && e2_writes),
      .wr_addr(e2_idx),
      .wr_data(DESC_RAM_W'(e2_code))
  );

  // return pipeline
  kntb_cellbuf_return #(
      .PORT(PORT)
  ) u_return (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pop_valid             (pop_valid),
      .pop_read              (pop_read),
      .client_read           (client_read),
      .pop_client            (pop_client),
      .pop_class             (pop_class),
      .pop_queue             (pop_queue),
      .pop_idx               (pop_idx),
      .walk_valid            (walk_valid),
      .walk_answer_reads     (walk_answer_reads),
      .side_read             (side_read),
      .side_idx              (e2_idx),
      .cells_read            (cells_read),
      .cells_idx             (cells_idx),
      .cells_part            (cells_part),
      .cells_bare            (cells_bare),
      .link_error            (link_error),
      .store_rd_code         (store_rd_data[DESC_CODE_W-1:0]),
      .p1_idx                (p1_idx),
      .p1_reject             (reject[p1_idx]),
      .p1_holds_cells        (holds_cells(p1_cells, p1_dest)),
      .p1_lead               (p1_lead),
      .p1_part               (p1_part),
      .p1_walk               (p1_walk),
      .p1_side               (p1_side),
      .p1_cells_read         (p1_cells_read),
      .walk_answer           (walk_answer),
      .walk_answer_idx       (walk_answer_idx),
      .internal_free         (internal_free),
      .internal_free_idx     (internal_free_idx),
      .list_valid            (list_valid),
      .list_side             (list_side),
      .list_cells            (list_cells),
      .list_first            (list_first),
      .cbuf_egr_purged_posted(cbuf_egr_purged_posted),
      .walk_bar0_free        (walk_bar0_free),
      .cbuf_egr_desc_valid   (cbuf_egr_desc_valid),
      .cbuf_egr_desc_empty   (cbuf_egr_desc_empty),
      .cbuf_egr_desc_class   (cbuf_egr_desc_class),
      .cbuf_egr_desc_idx     (cbuf_egr_desc_idx),
      .cbuf_egr_desc         (cbuf_egr_desc),
      .desc_corrected        (desc_corrected),
      .desc_uncorrectable    (desc_uncorrectable)
  );

  assign list_num_cells = p1_part ? p1_lead : p1_cells;
  assign list_partial = p1_part;
  assign list_idx = p1_idx;
  // a read that may free cells waits until the list of the one before is
  // taken, without looking at the cells of either
  assign list_path_free = list_free && !p1_walk && !p1_cells_read;
  assign side_path_free = side_list_free && !p1_side;
  assign desc_free_count = free_count;
  assign desc_take = take;
  assign desc_take_idx = take_idx;
  assign desc_push = free_push;
  assign desc_push_idx = free_push_idx;

  logic unused_store_pad;
  assign unused_store_pad = ^store_rd_data[DESC_RAM_W-1:DESC_CODE_W];

endmodule

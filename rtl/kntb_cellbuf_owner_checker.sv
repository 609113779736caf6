module kntb_cellbuf_owner_checker
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic cells_ready,
    input logic descs_ready,
    input kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr,
    input logic [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_valid,
    input logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
    input logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
    input logic [NUM_PORTS-1:0] cbuf_egr_desc_empty,
    input kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_valid,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_answer,
    input logic [NUM_PORTS-1:0] egr_cbuf_free_cells,
    input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] egr_cbuf_free_lead,
    input logic list_partial,
    input kntb_desc_idx_t list_idx,
    input logic [NUM_PORTS-1:0] read_grant,
    input kntb_cell_ptr_t [NUM_PORTS-1:0] read_grant_ptr,
    input logic [NUM_PORTS-1:0] read_grant_keep,
    input logic drop_free_valid,
    input kntb_cell_ptr_t drop_free_ptr,
    input logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count,
    input logic [DESC_CNT_W-1:0] desc_free_count,
    input logic ing_cbuf_enq_valid,
    input logic cbuf_ing_enq_ready,
    input kntb_enq_op_e ing_cbuf_enq_op,
    input kntb_desc_idx_t ing_cbuf_enq_link_idx,
    input logic list_valid,
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] cbuf_ctn_purge_done,
    input kntb_port_t ing_cbuf_enq_dest,
    input kntb_desc_t ing_cbuf_enq_desc,
    input logic ing_cbuf_drop_valid,
    input logic cbuf_ing_drop_ready,
    input logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] ing_cbuf_drop_cells,
    input logic [TLP_CELL_CNT_W-1:0] ing_cbuf_drop_num_cells,
    input logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] list_cells,
    input logic [TLP_CELL_CNT_W-1:0] list_num_cells,
    input logic [TLP_CELL_CNT_W-1:0] list_first,
    input kntb_desc_idx_t [NUM_PORTS-1:0] egr_cbuf_free_idx,
    input logic desc_take,
    input kntb_desc_idx_t desc_take_idx,
    input logic [kntb_cellbuf_pkg::FREE_SOURCES-1:0] desc_push,
    input kntb_desc_idx_t [kntb_cellbuf_pkg::FREE_SOURCES-1:0] desc_push_idx
);

  // ownership of every cell and descriptor, as the formal proof of the buffer states it
  // Each cell is free, written and not yet enqueued, owned by one descriptor, being read or in the release. Each
  // descriptor is free, on its way into a queue, held, in one live queue or one list of the purge walk, with one
  // client, walked, answered or on its way back to the free list. The events of the buffer move the shadow, and
  // every event must find its cell or descriptor in the state it needs. The shadow keeps every live queue and
  // every list of the walk as a linked list of its own, so a pop or a walk step must take its head.
  typedef enum logic [2:0] {
    OWN_CELL_FREE,
    OWN_CELL_ARRIVING,
    OWN_CELL_OWNED,
    OWN_CELL_READING,
    OWN_CELL_RELEASING
  } own_cell_e;

  typedef enum logic [2:0] {
    OWN_DESC_FREE,
    OWN_DESC_ENQUEUED,
    OWN_DESC_HELD,
    OWN_DESC_LISTED,
    OWN_DESC_CLIENT,
    OWN_DESC_WALKED,
    OWN_DESC_ANSWERED,
    OWN_DESC_FREEING
  } own_desc_e;

  localparam int unsigned OWN_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned OWN_QUEUE_W = $clog2(OWN_QUEUES);
  localparam int unsigned OWN_LOCAL_QUEUE = PORT * NUM_CLASSES + int'(LOCAL_QUEUE_CLASS);
  localparam int unsigned OWN_OFFERED = 0;
  localparam int unsigned OWN_READ = 1;
  localparam int unsigned OWN_RELEASE = 2;
  localparam int unsigned OWN_LIST = 3;
  localparam int unsigned OWN_POP = 4;
  localparam int unsigned OWN_WALK = 5;
  localparam int unsigned OWN_ANSWER = 6;
  localparam int unsigned OWN_PUSH = 7;
  localparam int unsigned OWN_TAKE = 8;
  localparam int unsigned OWN_LINK = 9;
  localparam int unsigned OWN_DELIVER = 10;
  localparam int unsigned OWN_QUEUE = 11;
  localparam int unsigned OWN_COUNT = 12;
  localparam int unsigned OWN_ERRORS = 13;

  typedef logic [OWN_QUEUE_W-1:0] own_queue_t;

  typedef struct packed {
    kntb_desc_idx_t head;
    kntb_desc_idx_t tail;
    logic [DESC_CNT_W-1:0] count;
  } own_list_t;

  own_cell_e own_cell_q[NUM_CELLS];
  own_cell_e own_cell_d[NUM_CELLS];
  kntb_desc_idx_t own_cell_owner_q[NUM_CELLS];
  kntb_desc_idx_t own_cell_owner_d[NUM_CELLS];
  logic [2:0] own_cell_position_q[NUM_CELLS];
  logic [2:0] own_cell_position_d[NUM_CELLS];
  own_desc_e own_desc_q[NUM_DESCS];
  own_desc_e own_desc_d[NUM_DESCS];
  own_queue_t own_queue_q[NUM_DESCS];
  own_queue_t own_queue_d[NUM_DESCS];
  kntb_port_t own_client_q[NUM_DESCS];
  kntb_port_t own_client_d[NUM_DESCS];
  kntb_desc_idx_t own_next_q[NUM_DESCS];
  kntb_desc_idx_t own_next_d[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] own_lead_q[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] own_lead_d[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] own_held_q[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] own_held_d[NUM_DESCS];
  logic [NUM_DESCS-1:0] own_delivered_q;
  logic [NUM_DESCS-1:0] own_delivered_d;
  logic [NUM_DESCS-1:0] own_bare_q;
  logic [NUM_DESCS-1:0] own_bare_d;
  logic [NUM_DESCS-1:0] own_partial_q;
  logic [NUM_DESCS-1:0] own_partial_d;
  own_list_t own_live_q[OWN_QUEUES];
  own_list_t own_live_d[OWN_QUEUES];
  own_list_t own_walk_q[OWN_QUEUES];
  own_list_t own_walk_d[OWN_QUEUES];
  logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] own_used_q;
  logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] own_used_d;
  logic [DESC_CNT_W-1:0] own_taken_q;
  logic [DESC_CNT_W-1:0] own_taken_d;
  logic [NUM_PORTS-1:0] own_reading_q;
  kntb_cell_ptr_t [NUM_PORTS-1:0] own_reading_ptr_q;
  logic [2:0] own_pushing_q;
  logic [2:0] own_pushes;
  logic [NUM_PORTS-1:0][1:0] own_owed_q;
  logic [OWN_ERRORS-1:0] own_error;
  logic [OWN_ERRORS-1:0] own_error_q;

  function automatic own_queue_t own_queue_of(input kntb_port_t dest,
                                              input kntb_class_e queue_class);
    return own_queue_t'(int'(dest) * NUM_CLASSES + int'(queue_class));
  endfunction

  function automatic logic [TLP_CELL_CNT_W-1:0] own_cells_of(input kntb_desc_t desc);
    logic [TLP_DATA_CREDIT_W-1:0] credits;
    credits = data_credits(desc.length);
    return tlp_has_data(desc.tlp_type) ? TLP_CELL_CNT_W'((10'(credits) + 10'd3) >> 2) : '0;
  endfunction

  function automatic logic [BANK_W-1:0] own_bank_of(input kntb_cell_ptr_t ptr);
    return ptr[CELL_W-1-:BANK_W];
  endfunction

  always_comb begin
    own_cell_d = own_cell_q;
    own_cell_owner_d = own_cell_owner_q;
    own_cell_position_d = own_cell_position_q;
    own_desc_d = own_desc_q;
    own_queue_d = own_queue_q;
    own_client_d = own_client_q;
    own_next_d = own_next_q;
    own_lead_d = own_lead_q;
    own_held_d = own_held_q;
    own_delivered_d = own_delivered_q;
    own_bare_d = own_bare_q;
    own_partial_d = own_partial_q;
    own_live_d = own_live_q;
    own_walk_d = own_walk_q;
    own_used_d = own_used_q;
    own_taken_d = own_taken_q;
    own_pushes = '0;
    own_error = '0;

    // reads of the last cycle are back in their free lists
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (own_reading_q[client]) begin
        own_cell_d[own_reading_ptr_q[client]] = OWN_CELL_FREE;
        own_used_d[own_bank_of(own_reading_ptr_q[client])] -= CELL_CNT_W'(1);
      end
    end

    // offered and written pointers name free cells
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (cbuf_ing_cell_alloc_valid[slot]) begin
        own_error[OWN_OFFERED] |= own_cell_q[cbuf_ing_cell_alloc_ptr[slot]] != OWN_CELL_FREE;
      end
      if (ing_cbuf_cell_wr_valid[slot]) begin
        own_cell_d[cbuf_ing_cell_alloc_ptr[slot]] = OWN_CELL_ARRIVING;
        own_used_d[own_bank_of(cbuf_ing_cell_alloc_ptr[slot])] += CELL_CNT_W'(1);
      end
    end
    own_error[OWN_OFFERED] |= &cbuf_ing_cell_alloc_valid
        && cbuf_ing_cell_alloc_ptr[0] == cbuf_ing_cell_alloc_ptr[1];

    // a granted read names a cell of a descriptor that its client holds, and a read without keep frees it
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (read_grant[client]) begin
        kntb_desc_idx_t owner;
        owner = own_cell_owner_q[read_grant_ptr[client]];
        own_error[OWN_READ] |= own_cell_d[read_grant_ptr[client]] != OWN_CELL_OWNED;
        own_error[OWN_READ] |= own_desc_q[owner] != OWN_DESC_CLIENT;
        own_error[OWN_READ] |= own_client_q[owner] != kntb_port_t'(client);
        if (!read_grant_keep[client]) begin
          own_cell_d[read_grant_ptr[client]] = OWN_CELL_READING;
          own_held_d[owner] -= TLP_CELL_CNT_W'(1);
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (u_cells.read_free_valid[bank]) begin
        own_error[OWN_READ] |= own_cell_d[{BANK_W'(bank), u_cells.read_free_row[bank]}] != OWN_CELL_READING;
      end
    end

    // the release frees only cells handed to it
    if (drop_free_valid) begin
      own_error[OWN_RELEASE] |= own_cell_d[drop_free_ptr] != OWN_CELL_RELEASING;
      own_cell_d[drop_free_ptr] = OWN_CELL_FREE;
      own_used_d[own_bank_of(drop_free_ptr)] -= CELL_CNT_W'(1);
    end

    // a released list holds exactly the cells its descriptor still owns, in place
    if (list_valid) begin
      if (list_partial) begin
        own_error[OWN_LIST] |= !(own_desc_q[list_idx] inside {OWN_DESC_CLIENT, OWN_DESC_FREEING});
        own_error[OWN_LIST] |= !own_partial_q[list_idx];
        own_error[OWN_LIST] |= list_first != '0 || list_num_cells != own_lead_q[list_idx];
      end else begin
        own_error[OWN_LIST] |= !(own_desc_q[list_idx] inside {OWN_DESC_FREEING, OWN_DESC_WALKED});
      end
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < list_num_cells) begin
          logic [CELL_W-1:0] listed;
          listed = list_cells[3'(list_first)+3'(number)];
          own_error[OWN_LIST] |= own_cell_d[listed] != OWN_CELL_OWNED;
          own_error[OWN_LIST] |= own_cell_owner_d[listed] != list_idx;
          own_error[OWN_LIST] |= own_cell_position_d[listed] != 3'(list_first) + 3'(number);
          own_cell_d[listed] = OWN_CELL_RELEASING;
        end
      end
      own_held_d[list_idx] -= list_num_cells;
    end

    // drops give back cells that no enqueue took
    if (ing_cbuf_drop_valid && cbuf_ing_drop_ready) begin
      for (int number = 0; number < MAX_TLP_CELLS; number++) begin
        if (TLP_CELL_CNT_W'(number) < ing_cbuf_drop_num_cells) begin
          own_cell_d[ing_cbuf_drop_cells[number]] = OWN_CELL_RELEASING;
        end
      end
    end

    // a pop takes the head of a live queue
    if (u_queues.client_read) begin
      own_queue_t queue;
      queue = own_queue_t'(u_queues.pop_queue);
      own_error[OWN_POP] |= own_desc_q[u_queues.pop_idx] != OWN_DESC_LISTED;
      own_error[OWN_POP] |= own_live_q[queue].count == '0 || own_live_q[queue].head != u_queues.pop_idx;
      own_live_d[queue].head = own_next_q[u_queues.pop_idx];
      own_live_d[queue].count -= DESC_CNT_W'(1);
      own_desc_d[u_queues.pop_idx] = OWN_DESC_CLIENT;
      own_client_d[u_queues.pop_idx] = u_queues.pop_client;
      own_delivered_d[u_queues.pop_idx] = 1'b0;
    end

    // the walk takes the head of a list it detached, and answers it or frees it
    if (u_queues.walk_valid) begin
      own_queue_t queue;
      queue = '0;
      for (int index = 0; index < OWN_QUEUES; index++) begin
        if (u_queues.walk_hit[index]) queue = own_queue_t'(index);
      end
      own_error[OWN_WALK] |= !$onehot(u_queues.walk_hit);
      own_error[OWN_WALK] |= own_desc_q[u_queues.walk_idx] != OWN_DESC_LISTED;
      own_error[OWN_WALK] |= own_walk_q[queue].count == '0 || own_walk_q[queue].head != u_queues.walk_idx;
      own_walk_d[queue].head = own_next_q[u_queues.walk_idx];
      own_walk_d[queue].count -= DESC_CNT_W'(1);
      own_desc_d[u_queues.walk_idx] = OWN_DESC_WALKED;
    end
    if (u_queues.walk_answer) begin
      own_error[OWN_WALK] |= own_desc_q[u_queues.walk_answer_idx] != OWN_DESC_WALKED;
      own_desc_d[u_queues.walk_answer_idx] = OWN_DESC_ANSWERED;
    end

    // an answer that finds the local queue closed is freed instead
    if (u_queues.u_pending.drop_found) begin
      own_error[OWN_ANSWER] |= own_desc_q[u_queues.u_pending.answer_idx] != OWN_DESC_ANSWERED;
      own_desc_d[u_queues.u_pending.answer_idx] = OWN_DESC_FREEING;
      own_bare_d[u_queues.u_pending.answer_idx] = 1'b0;
    end
    if (u_queues.u_pending.drop_held) begin
      own_error[OWN_ANSWER] |= own_desc_q[u_queues.u_pending.relink_idx_q] != OWN_DESC_ANSWERED;
      own_desc_d[u_queues.u_pending.relink_idx_q] = OWN_DESC_FREEING;
      own_bare_d[u_queues.u_pending.relink_idx_q] = 1'b0;
    end

    // an index goes back to the free list once, from the source that freed it, and owns no cell then
    for (int source = 0; source < kntb_cellbuf_pkg::FREE_SOURCES; source++) begin
      if (desc_push[source]) begin
        if (source == kntb_cellbuf_pkg::INTERNAL_FREE) begin
          own_error[OWN_PUSH] |= !(own_desc_d[desc_push_idx[source]] inside {OWN_DESC_FREEING, OWN_DESC_WALKED});
        end else begin
          own_error[OWN_PUSH] |= own_desc_d[desc_push_idx[source]] != OWN_DESC_FREEING;
          own_error[OWN_PUSH] |= !own_bare_d[desc_push_idx[source]];
          own_error[OWN_PUSH] |= own_client_q[desc_push_idx[source]] != kntb_port_t'(source);
        end
        own_error[OWN_PUSH] |= own_held_d[desc_push_idx[source]] != '0;
        own_desc_d[desc_push_idx[source]] = OWN_DESC_FREE;
        own_partial_d[desc_push_idx[source]] = 1'b0;
        own_pushes = own_pushes + 3'd1;
      end
    end
    own_taken_d -= DESC_CNT_W'(own_pushes);

    // a taken index is free, and an enqueue takes the cells its ingress wrote
    if (desc_take) begin
      own_error[OWN_TAKE] |= own_desc_q[desc_take_idx] != OWN_DESC_FREE;
      own_desc_d[desc_take_idx] = (ing_cbuf_enq_op == ENQ_HOLD) ? OWN_DESC_HELD : OWN_DESC_ENQUEUED;
      own_queue_d[desc_take_idx] = own_queue_of(ing_cbuf_enq_dest, (ing_cbuf_enq_op == ENQ_QUEUE) ?
                                                u_queues.ing_cbuf_enq_class : CLS_CPL);
      own_partial_d[desc_take_idx] = 1'b0;
      own_lead_d[desc_take_idx] = '0;
      own_held_d[desc_take_idx] = '0;
      own_taken_d += DESC_CNT_W'(1);
      if (ing_cbuf_enq_op inside {ENQ_QUEUE, ENQ_HOLD} && ing_cbuf_enq_dest != kntb_port_t'(PORT)) begin
        own_held_d[desc_take_idx] = own_cells_of(ing_cbuf_enq_desc);
        for (int number = 0; number < MAX_TLP_CELLS; number++) begin
          if (TLP_CELL_CNT_W'(number) < own_cells_of(ing_cbuf_enq_desc)) begin
            own_cell_d[ing_cbuf_enq_desc.cells[number]] = OWN_CELL_OWNED;
            own_cell_owner_d[ing_cbuf_enq_desc.cells[number]] = desc_take_idx;
            own_cell_position_d[ing_cbuf_enq_desc.cells[number]] = 3'(number);
          end
        end
      end
    end

    // held descriptors are linked or freed by name
    if (ing_cbuf_enq_valid && cbuf_ing_enq_ready && ing_cbuf_enq_op == ENQ_LINK) begin
      own_desc_d[ing_cbuf_enq_link_idx]  = OWN_DESC_ENQUEUED;
      own_queue_d[ing_cbuf_enq_link_idx] = own_queue_of(ing_cbuf_enq_dest, CLS_CPL);
    end
    if (ing_cbuf_enq_valid && cbuf_ing_enq_ready && ing_cbuf_enq_op == ENQ_FREE) begin
      own_desc_d[ing_cbuf_enq_link_idx] = OWN_DESC_FREEING;
      own_bare_d[ing_cbuf_enq_link_idx] = 1'b0;
    end

    // a link appends to the live queue, or to the list of the walk when the queue is closed
    if (u_queues.link_fire) begin
      own_queue_t queue;
      kntb_desc_idx_t linked;
      queue  = own_queue_t'(u_queues.link_queue);
      linked = u_queues.link_idx;
      if (u_queues.relink_fire) begin
        own_error[OWN_LINK] |= own_desc_q[linked] != OWN_DESC_ANSWERED;
        own_error[OWN_LINK] |= int'(queue) != OWN_LOCAL_QUEUE || u_queues.link_join;
      end else begin
        own_error[OWN_LINK] |= own_desc_q[linked] != OWN_DESC_ENQUEUED || own_queue_q[linked] != queue;
      end
      if (u_queues.link_join) begin
        if (own_walk_d[queue].count == '0) own_walk_d[queue].head = linked;
        else own_next_d[own_walk_d[queue].tail] = linked;
        own_walk_d[queue].tail = linked;
        own_walk_d[queue].count += DESC_CNT_W'(1);
      end else begin
        if (own_live_d[queue].count == '0) own_live_d[queue].head = linked;
        else own_next_d[own_live_d[queue].tail] = linked;
        own_live_d[queue].tail = linked;
        own_live_d[queue].count += DESC_CNT_W'(1);
      end
      own_desc_d[linked]  = OWN_DESC_LISTED;
      own_queue_d[linked] = queue;
    end

    // a detached queue goes behind what the walk still holds of it
    for (int queue = 0; queue < OWN_QUEUES; queue++) begin
      if (u_queues.detach[queue] && own_live_d[queue].count != '0) begin
        if (own_walk_d[queue].count == '0) own_walk_d[queue].head = own_live_d[queue].head;
        else own_next_d[own_walk_d[queue].tail] = own_live_d[queue].head;
        own_walk_d[queue].tail = own_live_d[queue].tail;
        own_walk_d[queue].count += own_live_d[queue].count;
        own_live_d[queue].count = '0;
      end
    end

    // the answer to a pop goes once to the client that was granted it
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (cbuf_egr_desc_valid[client] && !cbuf_egr_desc_empty[client]) begin
        kntb_desc_idx_t given;
        given = u_queues.cbuf_egr_desc_idx[client];
        own_error[OWN_DELIVER] |= own_desc_q[given] != OWN_DESC_CLIENT;
        own_error[OWN_DELIVER] |= own_client_q[given] != kntb_port_t'(client) || own_delivered_q[given];
        own_error[OWN_DELIVER] |= cbuf_egr_desc_class[client] != kntb_class_e'(int'(own_queue_q[given]) % NUM_CLASSES);
        own_delivered_d[given] = 1'b1;
      end
    end

    // client frees
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (egr_cbuf_free_valid[client]) begin
        if (egr_cbuf_free_answer[client]) begin
          own_desc_d[egr_cbuf_free_idx[client]] = OWN_DESC_ANSWERED;
        end else if (egr_cbuf_free_cells[client]) begin
          own_desc_d[egr_cbuf_free_idx[client]] = OWN_DESC_FREEING;
          own_bare_d[egr_cbuf_free_idx[client]] = 1'b0;
        end else if (egr_cbuf_free_lead[client] != '0) begin
          own_partial_d[egr_cbuf_free_idx[client]] = 1'b1;
          own_lead_d[egr_cbuf_free_idx[client]] = egr_cbuf_free_lead[client];
        end else begin
          own_desc_d[egr_cbuf_free_idx[client]] = OWN_DESC_FREEING;
          own_bare_d[egr_cbuf_free_idx[client]] = 1'b1;
        end
      end
    end

    // the live queues, the free counts and the purge answers agree with the shadow
    for (int queue = 0; queue < OWN_QUEUES; queue++) begin
      own_error[OWN_QUEUE] |= u_queues.nonempty_q[queue] != (own_live_q[queue].count != '0);
      own_error[OWN_QUEUE] |= own_live_q[queue].count != '0
          && (u_queues.head_q[queue] != own_live_q[queue].head || u_queues.tail_q[queue] != own_live_q[queue].tail);
    end
    own_error[OWN_COUNT] |= descs_ready
        && own_taken_q + desc_free_count + DESC_CNT_W'(own_pushing_q) != DESC_CNT_W'(NUM_DESCS);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      own_error[OWN_COUNT] |= cells_ready && own_used_q[bank] + bank_free_count[bank] != CELL_CNT_W'(BANK_CELLS);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      own_error[OWN_COUNT] |= cbuf_ctn_purge_done[port] && own_owed_q[port] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_CELLS; index++) begin
        own_cell_q[index] <= OWN_CELL_FREE;
        own_cell_owner_q[index] <= '0;
        own_cell_position_q[index] <= '0;
      end
      for (int index = 0; index < NUM_DESCS; index++) begin
        own_desc_q[index]   <= OWN_DESC_FREE;
        own_queue_q[index]  <= '0;
        own_client_q[index] <= '0;
        own_next_q[index]   <= '0;
        own_lead_q[index]   <= '0;
        own_held_q[index]   <= '0;
      end
      for (int queue = 0; queue < OWN_QUEUES; queue++) begin
        own_live_q[queue] <= '0;
        own_walk_q[queue] <= '0;
      end
      own_delivered_q <= '0;
      own_bare_q <= '0;
      own_partial_q <= '0;
      own_used_q <= '0;
      own_taken_q <= '0;
      own_reading_q <= '0;
      own_reading_ptr_q <= '0;
      own_pushing_q <= '0;
      own_owed_q <= '0;
      own_error_q <= '0;
    end else begin
      own_cell_q <= own_cell_d;
      own_cell_owner_q <= own_cell_owner_d;
      own_cell_position_q <= own_cell_position_d;
      own_desc_q <= own_desc_d;
      own_queue_q <= own_queue_d;
      own_client_q <= own_client_d;
      own_next_q <= own_next_d;
      own_lead_q <= own_lead_d;
      own_held_q <= own_held_d;
      own_delivered_q <= own_delivered_d;
      own_bare_q <= own_bare_d;
      own_partial_q <= own_partial_d;
      own_live_q <= own_live_d;
      own_walk_q <= own_walk_d;
      own_used_q <= own_used_d;
      own_taken_q <= own_taken_d;
      own_reading_q <= read_grant & ~read_grant_keep;
      own_reading_ptr_q <= read_grant_ptr;
      own_pushing_q <= own_pushes;
      for (int port = 0; port < NUM_PORTS; port++) begin
        own_owed_q[port] <= own_owed_q[port] + 2'(ctn_purge[port]) - 2'(cbuf_ctn_purge_done[port]);
      end
      own_error_q <= own_error;
    end
  end

  a_owner_offered_free :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_OFFERED]);

  a_owner_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_READ]);

  a_owner_release_handed :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_RELEASE]);

  a_owner_list_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_LIST]);

  a_owner_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_POP]);

  a_owner_walk_head :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_WALK]);

  a_owner_answer_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_ANSWER]);

  a_owner_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_PUSH]);

  a_owner_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_TAKE]);

  a_owner_link_once :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_LINK]);

  a_owner_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_DELIVER]);

  a_owner_queues :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_QUEUE]);

  a_owner_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !own_error_q[OWN_COUNT]);

endmodule

bind kntb_cellbuf kntb_cellbuf_owner_checker #(
    .PORT(PORT)
) u_owner_checker (.*);

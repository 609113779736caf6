module kntb_egress_prefetch
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [2:0] ctl_prefetch_max_payload,

  // descriptor pops from one source buffer
  output logic egr_cbuf_pop_valid,
  output kntb_class_e egr_cbuf_pop_class,
  input logic cbuf_egr_pop_credit,
  input logic [NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
  input logic cbuf_egr_desc_valid,
  input logic cbuf_egr_desc_empty,
  input kntb_class_e cbuf_egr_desc_class,
  input kntb_desc_idx_t cbuf_egr_desc_idx,
  input kntb_desc_t cbuf_egr_desc,

  // heads
  input logic [NUM_CLASSES-1:0] sched_prefetch_pop,
  output logic [NUM_CLASSES-1:0] prefetch_head_valid,
  output logic [NUM_CLASSES-1:0] prefetch_class_empty,
  output kntb_desc_t [NUM_CLASSES-1:0] prefetch_head_desc,
  output kntb_desc_idx_t [NUM_CLASSES-1:0] prefetch_head_idx,
  output logic [NUM_CLASSES-1:0] prefetch_head_load,
  output logic [NUM_CLASSES-1:0] prefetch_head_valid_next,
  output kntb_head_t [NUM_CLASSES-1:0] prefetch_head_next,

  // ordering fields
  output kntb_head_select_e [NUM_CLASSES-1:0] prefetch_head_select,
  output logic [NUM_CLASSES-1:0][SEQ_W-1:0] prefetch_head_stamp,
  output logic [NUM_CLASSES-1:0] prefetch_head_free,
  output logic [NUM_CLASSES-1:0][SEQ_W-1:0] prefetch_second_stamp,
  output logic [NUM_CLASSES-1:0] prefetch_second_free,
  output logic [NUM_CLASSES-1:0] prefetch_second_valid,
  output kntb_head_t [NUM_CLASSES-1:0] prefetch_second,
  output logic [SEQ_W-1:0] prefetch_return_stamp,
  output logic prefetch_return_free
);

  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);
  localparam int unsigned SLOT_CNT_W = $clog2(CBUF_POP_SLOTS + 1);
  localparam int unsigned TAIL_PTR_W = $clog2(PREFETCH_TAIL);
  localparam int unsigned TAIL_CNT_W = $clog2(PREFETCH_TAIL + 1);
  localparam int unsigned TAIL_ADDR_W = CLASS_IDX_W + TAIL_PTR_W;
  localparam int unsigned TAIL_ROWS = 2 ** TAIL_ADDR_W;

  typedef struct packed {
    kntb_desc_idx_t idx;
    kntb_desc_t desc;
  } tail_word_t;

  localparam int unsigned TAIL_WORD_W = $bits(tail_word_t);

  if (PREFETCH_DEPTH >= 2 ** PREFETCH_CNT_W || PREFETCH_FLOPS < 2) begin : g_depth_check
    $error("kntb_egress_prefetch: depth %0d does not fit its count", PREFETCH_DEPTH);
  end

  // class a number of steps after the first, without a divide
  function automatic logic [CLASS_IDX_W-1:0] rotate(input logic [CLASS_IDX_W-1:0] first,
                                                    input logic [CLASS_IDX_W-1:0] step);
    logic [CLASS_IDX_W:0] sum;
    sum = {1'b0, first} + {1'b0, step};
    return (sum >= (CLASS_IDX_W + 1)'(NUM_CLASSES)) ? CLASS_IDX_W'(sum - (CLASS_IDX_W + 1)'(NUM_CLASSES)) :
        CLASS_IDX_W'(sum);
  endfunction

  // link inputs
  logic credit_q;
  logic [NUM_CLASSES-1:0] nonempty_q;
  logic answer_valid_q;
  logic answer_empty_q;
  kntb_class_e answer_class_q;
  tail_word_t answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
      nonempty_q <= '0;
      answer_valid_q <= 1'b0;
      answer_empty_q <= 1'b0;
      answer_class_q <= CLS_P;
    end else begin
      credit_q <= cbuf_egr_pop_credit;
      nonempty_q <= cbuf_egr_voq_nonempty;
      answer_valid_q <= cbuf_egr_desc_valid;
      answer_empty_q <= cbuf_egr_desc_empty;
      answer_class_q <= cbuf_egr_desc_class;
    end
  end

  // descriptor fields carry no reset
  always_ff @(posedge clk) begin
    if (cbuf_egr_desc_valid) begin
      answer_q.idx  <= cbuf_egr_desc_idx;
      answer_q.desc <= cbuf_egr_desc;
    end
  end

  // head flops and tail ring per class
  kntb_head_t [NUM_CLASSES-1:0][PREFETCH_FLOPS-1:0] entry_q;
  kntb_head_t [NUM_CLASSES-1:0][PREFETCH_FLOPS-1:0] entry_d;
  logic [NUM_CLASSES-1:0][PREFETCH_FLOPS-1:0] entry_load;
  logic [NUM_CLASSES-1:0][PREFETCH_FLOPS-1:0] valid_q;
  logic [NUM_CLASSES-1:0][PREFETCH_FLOPS-1:0] valid_d;
  logic [NUM_CLASSES-1:0][TAIL_CNT_W-1:0] tail_count_q;
  logic [NUM_CLASSES-1:0][TAIL_PTR_W-1:0] tail_rd_ptr_q;
  logic [NUM_CLASSES-1:0][TAIL_PTR_W-1:0] tail_wr_ptr_q;
  logic out_valid_q;
  kntb_class_e out_class_q;
  tail_word_t out_word;

  logic answer_item;
  logic [NUM_CLASSES-1:0] behind;
  logic [NUM_CLASSES-1:0] flops_room;
  logic link_direct;
  logic tail_write;
  logic [TAIL_PTR_W-1:0] tail_wr_ptr;
  logic [TAIL_PTR_W-1:0] tail_rd_ptr;
  logic feed_valid;
  kntb_class_e feed_class;
  tail_word_t feed_word;
  kntb_head_t feed_entry;
  kntb_head_t [NUM_CLASSES-1:0] class_entry;
  logic [NUM_CLASSES-1:0] class_feed;
  logic [NUM_CLASSES-1:0] class_answer;
  logic [NUM_CLASSES-1:0] class_empty_answer;

  logic tail_read;
  logic [CLASS_IDX_W-1:0] tail_read_class;
  logic [NUM_CLASSES-1:0] tail_read_want;
  logic [CLASS_IDX_W-1:0] tail_ptr_q;

  // where the answer goes
  // placement uses registered state only, so neither the tail memory nor the feed waits for the
  // scheduler's pop
  assign answer_item = answer_valid_q && !answer_empty_q;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      behind[cls] = (tail_count_q[cls] != '0) || (out_valid_q && out_class_q == kntb_class_e'(cls));
      flops_room[cls] = !valid_q[cls][PREFETCH_FLOPS-1];
    end
  end

  always_comb begin
    link_direct = 1'b0;
    tail_wr_ptr = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (answer_class_q == kntb_class_e'(cls)) begin
        link_direct = answer_item && !out_valid_q && !behind[cls] && flops_room[cls];
        tail_wr_ptr = tail_wr_ptr_q[cls];
      end
    end
  end

  assign tail_write = answer_item && !link_direct;

  // feed
  assign feed_valid = out_valid_q || link_direct;
  assign feed_class = out_valid_q ? out_class_q : answer_class_q;
  assign feed_word = out_valid_q ? out_word : answer_q;

  // first piece of the feed
  assign feed_entry = head_info(
      feed_word.idx, feed_word.desc, ctl_prefetch_max_payload, feed_class == CLS_P
  );

  // fields per class
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_entry[cls] = feed_entry;
      class_entry[cls].desc.local_kind = LOCAL_NONE;
      if (cls == int'(CLS_P)) begin
        class_entry[cls].desc.requester_id = '0;
        class_entry[cls].desc.tag = '0;
        class_entry[cls].desc.cpl_status = CPL_SC;
        class_entry[cls].desc.byte_count = '0;
        class_entry[cls].desc.lower_addr = '0;
        class_entry[cls].desc.order_free = 1'b0;
        class_entry[cls].desc.stamp = '0;
        class_entry[cls].read_span = '0;
      end else begin
        class_entry[cls].rest_dws = '0;
      end
      if (cls == int'(CLS_NP)) begin
        // only memory reads reach a peer queue of this class
        class_entry[cls].desc.cells = '0;
        class_entry[cls].first_cells = '0;
        class_entry[cls].desc.cpl_status = CPL_SC;
        class_entry[cls].desc.byte_count = '0;
        class_entry[cls].desc.lower_addr = '0;
      end
      if (cls == int'(CLS_CPL)) begin
        class_entry[cls].read_span = '0;
      end
      class_feed[cls] = feed_valid && (feed_class == kntb_class_e'(cls));
      class_answer[cls] = answer_valid_q && (answer_class_q == kntb_class_e'(cls));
      class_empty_answer[cls] = class_answer[cls] && answer_empty_q;
    end
  end

  // head flops per class, entry 0 is the head
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int slot = 0; slot < PREFETCH_FLOPS; slot++) begin
        logic behind_valid;
        logic first_free;
        logic last_valid;
        behind_valid = (slot + 1 < PREFETCH_FLOPS) && valid_q[cls][(slot+1)%PREFETCH_FLOPS];
        first_free = !valid_q[cls][slot] && ((slot == 0) || valid_q[cls][(slot+PREFETCH_FLOPS-1)%
            PREFETCH_FLOPS]);
        last_valid = valid_q[cls][slot] && !behind_valid;

        entry_d[cls][slot] = class_entry[cls];
        entry_load[cls][slot] = 1'b0;
        valid_d[cls][slot] = valid_q[cls][slot];
        if (sched_prefetch_pop[cls]) begin
          if (behind_valid) begin
            entry_d[cls][slot] = entry_q[cls][(slot+1)%PREFETCH_FLOPS];
            entry_load[cls][slot] = 1'b1;
          end else begin
            entry_load[cls][slot] = last_valid && class_feed[cls];
            valid_d[cls][slot] = last_valid && class_feed[cls];
          end
        end else if (first_free && class_feed[cls]) begin
          entry_load[cls][slot] = 1'b1;
          valid_d[cls][slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int slot = 0; slot < PREFETCH_FLOPS; slot++) begin
        if (entry_load[cls][slot]) begin
          entry_q[cls][slot] <= entry_d[cls][slot];
        end
      end
    end
  end

  // tail reads
  // read a class only when its flops hold at most two entries after this feed, so the word finds
  // room without a pop and a blocked class never holds up another
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      int held;
      held = 0;
      for (int slot = 0; slot < PREFETCH_FLOPS; slot++) begin
        held += int'(valid_q[cls][slot]);
      end
      held += int'(out_valid_q && out_class_q == kntb_class_e'(cls));
      tail_read_want[cls] = (tail_count_q[cls] != '0) && (held < PREFETCH_FLOPS);
    end

    tail_read = 1'b0;
    tail_read_class = '0;
    for (int step = NUM_CLASSES - 1; step >= 0; step--) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (rotate(tail_ptr_q, CLASS_IDX_W'(step)) == CLASS_IDX_W'(cls) && tail_read_want[cls]) begin
          tail_read = 1'b1;
          tail_read_class = CLASS_IDX_W'(cls);
        end
      end
    end

    tail_rd_ptr = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (tail_read_class == CLASS_IDX_W'(cls)) begin
        tail_rd_ptr = tail_rd_ptr_q[cls];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_ptr_q <= '0;
      out_valid_q <= 1'b0;
      out_class_q <= CLS_P;
      tail_count_q <= '0;
      tail_rd_ptr_q <= '0;
      tail_wr_ptr_q <= '0;
    end else begin
      if (tail_read) begin
        tail_ptr_q <= (tail_read_class == CLASS_IDX_W'(NUM_CLASSES - 1)) ? '0 :
            tail_read_class + 1'b1;
      end
      out_valid_q <= tail_read;
      out_class_q <= kntb_class_e'(tail_read_class);
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        logic read_here;
        logic write_here;
        read_here = tail_read && (tail_read_class == CLASS_IDX_W'(cls));
        write_here = tail_write && (answer_class_q == kntb_class_e'(cls));
        if (read_here) begin
          tail_rd_ptr_q[cls] <= tail_rd_ptr_q[cls] + 1'b1;
        end
        if (write_here) begin
          tail_wr_ptr_q[cls] <= tail_wr_ptr_q[cls] + 1'b1;
        end
        if (read_here != write_here) begin
          tail_count_q[cls] <= write_here ? tail_count_q[cls] + 1'b1 : tail_count_q[cls] - 1'b1;
        end
      end
    end
  end

  kntb_ram_1r1w #(
      .DEPTH(TAIL_ROWS),
      .WIDTH(TAIL_WORD_W)
  ) u_tail (
      .clk    (clk),
      .rd_en  (tail_read),
      .rd_addr({tail_read_class, tail_rd_ptr}),
      .rd_data(out_word),
      .wr_en  (tail_write),
      .wr_addr({answer_class_q, tail_wr_ptr}),
      .wr_data(answer_q)
  );

  // pop slots at the buffer
  logic [SLOT_CNT_W-1:0] slots_q;
  logic slot_free;
  logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] occupancy_q;
  logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] occupancy_d;
  logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] pending_q;
  logic [NUM_CLASSES-1:0] probe_q;
  logic [NUM_CLASSES-1:0] room_q;
  logic [NUM_CLASSES-1:0] class_request;
  logic [NUM_CLASSES-1:0] class_issue;
  logic [CLASS_IDX_W-1:0] class_ptr_q;
  logic issue;
  logic [CLASS_IDX_W-1:0] issue_class;

  assign slot_free = (slots_q != '0) || credit_q;

  // pop requests
  // a class whose last answer was empty probes with one pop at a time until its hint falls, so a
  // stale hint wastes at most one pop per round trip
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_request[cls] = nonempty_q[cls] && room_q[cls] && (!probe_q[cls] || pending_q[cls] == '0)
          && (PREFETCH_CNT_W'(tail_count_q[cls]) + pending_q[cls] < PREFETCH_CNT_W'(PREFETCH_TAIL));
    end

    issue = 1'b0;
    issue_class = '0;
    for (int step = NUM_CLASSES - 1; step >= 0; step--) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (rotate(class_ptr_q, CLASS_IDX_W'(step)) == CLASS_IDX_W'(cls) && class_request[cls] && slot_free) begin
          issue = 1'b1;
          issue_class = CLASS_IDX_W'(cls);
        end
      end
    end

    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_issue[cls] = issue && (issue_class == CLASS_IDX_W'(cls));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_cbuf_pop_valid <= 1'b0;
      egr_cbuf_pop_class <= CLS_P;
      class_ptr_q <= '0;
      slots_q <= SLOT_CNT_W'(CBUF_POP_SLOTS);
    end else begin
      egr_cbuf_pop_valid <= issue;
      if (issue) begin
        egr_cbuf_pop_class <= kntb_class_e'(issue_class);
        class_ptr_q <= (issue_class == CLASS_IDX_W'(NUM_CLASSES - 1)) ? '0 : issue_class + 1'b1;
      end
      if (issue != credit_q) begin
        slots_q <= issue ? slots_q - 1'b1 : slots_q + 1'b1;
      end
    end
  end

  // descriptors held or owed
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      occupancy_d[cls] = occupancy_q[cls] + PREFETCH_CNT_W'(class_issue[cls]) -
          PREFETCH_CNT_W'(sched_prefetch_pop[cls]) - PREFETCH_CNT_W'(class_empty_answer[cls]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      room_q <= '0;
      pending_q <= '0;
      probe_q <= '0;
    end else begin
      occupancy_q <= occupancy_d;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        room_q[cls] <= occupancy_d[cls] < PREFETCH_CNT_W'(PREFETCH_DEPTH);
        if (class_issue[cls] != class_answer[cls]) begin
          pending_q[cls] <= class_issue[cls] ? pending_q[cls] + 1'b1 : pending_q[cls] - 1'b1;
        end
        if (class_answer[cls]) begin
          probe_q[cls] <= answer_empty_q;
        end else if (!nonempty_q[cls]) begin
          probe_q[cls] <= 1'b0;
        end
      end
    end
  end

  // next head
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      prefetch_head_desc[cls] = entry_q[cls][0].desc;
      prefetch_head_idx[cls] = entry_q[cls][0].idx;
      prefetch_head_stamp[cls] = entry_q[cls][0].desc.stamp;
      prefetch_head_free[cls] = entry_q[cls][0].desc.order_free;
      prefetch_second_stamp[cls] = entry_q[cls][1].desc.stamp;
      prefetch_second_free[cls] = entry_q[cls][1].desc.order_free;
      prefetch_second_valid[cls] = valid_q[cls][1];
      prefetch_second[cls] = entry_q[cls][1];

      if (sched_prefetch_pop[cls] && valid_q[cls][1]) begin
        prefetch_head_select[cls] = HEAD_SECOND;
      end else if (sched_prefetch_pop[cls] || !valid_q[cls][0]) begin
        prefetch_head_select[cls] = HEAD_RETURN;
      end else begin
        prefetch_head_select[cls] = HEAD_KEEP;
      end

      prefetch_head_next[cls] = (prefetch_head_select[cls] == HEAD_SECOND) ? entry_q[cls][1] :
          class_entry[cls];
      prefetch_head_load[cls] = entry_load[cls][0];
      prefetch_head_valid_next[cls] = valid_d[cls][0];
      prefetch_head_valid[cls] = valid_q[cls][0];
      prefetch_class_empty[cls] = occupancy_q[cls] == '0;
    end
  end

  assign prefetch_return_stamp = feed_word.desc.stamp;
  assign prefetch_return_free  = feed_word.desc.order_free;

endmodule

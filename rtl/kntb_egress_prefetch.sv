module kntb_egress_prefetch
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [2:0] ctl_prefetch_max_payload,

  // descriptor pop from one source buffer
  input logic [NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,
  output logic egr_cbuf_desc_rd_req,
  output kntb_class_e egr_cbuf_desc_rd_class,
  input logic cbuf_egr_desc_rd_gnt,
  input logic cbuf_egr_desc_valid,
  input kntb_class_e cbuf_egr_desc_class,
  input kntb_desc_idx_t cbuf_egr_desc_idx,
  input kntb_desc_t cbuf_egr_desc,

  // heads
  input logic [NUM_CLASSES-1:0] sched_prefetch_pop,
  output logic [NUM_CLASSES-1:0] prefetch_head_valid,
  output kntb_desc_t [NUM_CLASSES-1:0] prefetch_head_desc,
  output kntb_desc_idx_t [NUM_CLASSES-1:0] prefetch_head_idx,
  output logic [NUM_CLASSES-1:0] prefetch_head_load,
  output logic [NUM_CLASSES-1:0] prefetch_head_valid_next,
  output kntb_head_t [NUM_CLASSES-1:0] prefetch_head_next,

  // ordering fields of the head, the entry behind it and the return bus
  output kntb_head_select_e [NUM_CLASSES-1:0] prefetch_head_select,
  output logic [NUM_CLASSES-1:0][SEQ_W-1:0] prefetch_head_stamp,
  output logic [NUM_CLASSES-1:0] prefetch_head_free,
  output logic [NUM_CLASSES-1:0][SEQ_W-1:0] prefetch_second_stamp,
  output logic [NUM_CLASSES-1:0] prefetch_second_free,
  output logic [SEQ_W-1:0] prefetch_return_stamp,
  output logic prefetch_return_free
);

  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);

  kntb_head_t return_entry;
  kntb_head_t [NUM_CLASSES-1:0] class_entry;
  kntb_head_t [NUM_CLASSES-1:0][PREFETCH_DEPTH-1:0] entry_q;
  kntb_head_t [NUM_CLASSES-1:0][PREFETCH_DEPTH-1:0] entry_d;
  logic [NUM_CLASSES-1:0][PREFETCH_DEPTH-1:0] entry_load;
  logic [NUM_CLASSES-1:0][PREFETCH_DEPTH-1:0] valid_q;
  logic [NUM_CLASSES-1:0][PREFETCH_DEPTH-1:0] valid_d;
  logic [NUM_CLASSES-1:0] class_return;
  logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] occupancy_q;
  logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] occupancy_d;
  logic [NUM_CLASSES-1:0] room_q;
  logic [NUM_CLASSES-1:0] class_request;
  logic [NUM_CLASSES-1:0] class_pick;
  logic [NUM_CLASSES-1:0] class_granted;
  logic [CLASS_IDX_W-1:0] class_ptr_q;
  logic [CLASS_IDX_W-1:0] class_ptr_d;

  // first piece worked out from the registered return bus
  assign return_entry = head_info(
      cbuf_egr_desc_idx, cbuf_egr_desc, ctl_prefetch_max_payload, cbuf_egr_desc_class == CLS_P
  );

  // fields a class never uses are dropped, so their flops go away
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_entry[cls] = return_entry;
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
    end
  end

  // queue per class, entry 0 is the head
  // A returned descriptor goes to the first free entry after the pop, so its
  // position is chosen between two precomputed places by the pop alone.
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_return[cls] = cbuf_egr_desc_valid && (cbuf_egr_desc_class == kntb_class_e'(cls));
      for (int slot = 0; slot < PREFETCH_DEPTH; slot++) begin
        logic behind_valid;
        logic first_free;
        logic last_valid;
        behind_valid = (slot + 1 < PREFETCH_DEPTH) && valid_q[cls][(slot+1)%PREFETCH_DEPTH];
        first_free = !valid_q[cls][slot] && ((slot == 0) || valid_q[cls][(slot+PREFETCH_DEPTH-1)%
            PREFETCH_DEPTH]);
        last_valid = valid_q[cls][slot] && !behind_valid;

        entry_d[cls][slot] = class_entry[cls];
        entry_load[cls][slot] = 1'b0;
        valid_d[cls][slot] = valid_q[cls][slot];
        if (sched_prefetch_pop[cls]) begin
          if (behind_valid) begin
            entry_d[cls][slot] = entry_q[cls][(slot+1)%PREFETCH_DEPTH];
            entry_load[cls][slot] = 1'b1;
          end else begin
            entry_load[cls][slot] = last_valid && class_return[cls];
            valid_d[cls][slot] = last_valid && class_return[cls];
          end
        end else if (first_free && class_return[cls]) begin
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

  // descriptor fields carry no reset
  always_ff @(posedge clk) begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int slot = 0; slot < PREFETCH_DEPTH; slot++) begin
        if (entry_load[cls][slot]) begin
          entry_q[cls][slot] <= entry_d[cls][slot];
        end
      end
    end
  end

  // pop requests, round robin over classes with room
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_request[cls] = cbuf_egr_voq_nonempty[cls] && room_q[cls];
    end

    class_pick = '0;
    for (int step = NUM_CLASSES - 1; step >= 0; step--) begin
      logic [CLASS_IDX_W-1:0] cls;
      cls = CLASS_IDX_W'((int'(class_ptr_q) + step) % NUM_CLASSES);
      if (class_request[cls]) begin
        class_pick = '0;
        class_pick[cls] = 1'b1;
      end
    end
  end

  assign egr_cbuf_desc_rd_req = |class_request;

  always_comb begin
    egr_cbuf_desc_rd_class = CLS_P;
    class_ptr_d = class_ptr_q;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (class_pick[cls]) begin
        egr_cbuf_desc_rd_class = kntb_class_e'(cls);
        class_ptr_d = (cls == NUM_CLASSES - 1) ? '0 : CLASS_IDX_W'(cls + 1);
      end
    end
    class_granted = cbuf_egr_desc_rd_gnt ? class_pick : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_ptr_q <= '0;
    end else if (cbuf_egr_desc_rd_gnt) begin
      class_ptr_q <= class_ptr_d;
    end
  end

  // descriptors held or popped and not yet returned; room is registered so
  // the pop request starts at flops
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      occupancy_d[cls] = occupancy_q[cls] + PREFETCH_CNT_W'(class_granted[cls]) -
          PREFETCH_CNT_W'(sched_prefetch_pop[cls]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      room_q <= '0;
    end else begin
      occupancy_q <= occupancy_d;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        room_q[cls] <= occupancy_d[cls] < PREFETCH_CNT_W'(PREFETCH_DEPTH);
      end
    end
  end

  // next head and the ordering inputs
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      prefetch_head_desc[cls] = entry_q[cls][0].desc;
      prefetch_head_idx[cls] = entry_q[cls][0].idx;
      prefetch_head_stamp[cls] = entry_q[cls][0].desc.stamp;
      prefetch_head_free[cls] = entry_q[cls][0].desc.order_free;
      prefetch_second_stamp[cls] = entry_q[cls][1].desc.stamp;
      prefetch_second_free[cls] = entry_q[cls][1].desc.order_free;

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
    end
  end

  assign prefetch_return_stamp = cbuf_egr_desc.stamp;
  assign prefetch_return_free  = cbuf_egr_desc.order_free;

endmodule

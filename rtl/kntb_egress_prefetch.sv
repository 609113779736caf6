module kntb_egress_prefetch
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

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
  output kntb_desc_t [NUM_CLASSES-1:0] prefetch_head_desc_next
);

  typedef struct packed {
    kntb_desc_idx_t idx;
    kntb_desc_t desc;
  } prefetch_entry_t;

  prefetch_entry_t [NUM_CLASSES-1:0] head_q;
  prefetch_entry_t [NUM_CLASSES-1:0] head_d;
  prefetch_entry_t [NUM_CLASSES-1:0] second_q;
  prefetch_entry_t [NUM_CLASSES-1:0] second_d;
  prefetch_entry_t return_entry;
  logic [NUM_CLASSES-1:0] head_valid_q;
  logic [NUM_CLASSES-1:0] head_valid_d;
  logic [NUM_CLASSES-1:0] second_valid_q;
  logic [NUM_CLASSES-1:0] second_valid_d;
  logic [NUM_CLASSES-1:0] head_load;
  logic [NUM_CLASSES-1:0] second_load;
  logic [NUM_CLASSES-1:0] class_return;
  logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] inflight_q;
  logic [NUM_CLASSES-1:0][PREFETCH_CNT_W-1:0] inflight_d;
  logic [NUM_CLASSES-1:0] class_room;
  logic [NUM_CLASSES-1:0] class_request;
  logic [NUM_CLASSES-1:0] class_pick;
  logic [NUM_CLASSES-1:0] class_granted;
  logic [$clog2(NUM_CLASSES)-1:0] class_ptr_q;
  logic [$clog2(NUM_CLASSES)-1:0] class_ptr_d;
  logic class_ptr_en;

  assign return_entry = '{idx: cbuf_egr_desc_idx, desc: cbuf_egr_desc};

  // queue per class
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_return[cls] = cbuf_egr_desc_valid && (cbuf_egr_desc_class == kntb_class_e'(cls));
      head_load[cls] = 1'b0;
      second_load[cls] = 1'b0;
      head_d[cls] = head_q[cls];
      second_d[cls] = second_q[cls];
      head_valid_d[cls] = head_valid_q[cls];
      second_valid_d[cls] = second_valid_q[cls];

      if (sched_prefetch_pop[cls]) begin
        if (second_valid_q[cls]) begin
          head_load[cls] = 1'b1;
          head_d[cls] = second_q[cls];
          second_valid_d[cls] = class_return[cls];
          second_load[cls] = class_return[cls];
          second_d[cls] = return_entry;
        end else begin
          head_valid_d[cls] = class_return[cls];
          head_load[cls] = class_return[cls];
          head_d[cls] = return_entry;
        end
      end else if (class_return[cls]) begin
        if (head_valid_q[cls]) begin
          second_valid_d[cls] = 1'b1;
          second_load[cls] = 1'b1;
          second_d[cls] = return_entry;
        end else begin
          head_valid_d[cls] = 1'b1;
          head_load[cls] = 1'b1;
          head_d[cls] = return_entry;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q   <= '0;
      second_valid_q <= '0;
    end else begin
      head_valid_q   <= head_valid_d;
      second_valid_q <= second_valid_d;
    end
  end

  // descriptor fields carry no reset
  always_ff @(posedge clk) begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (head_load[cls]) begin
        head_q[cls] <= head_d[cls];
      end
      if (second_load[cls]) begin
        second_q[cls] <= second_d[cls];
      end
    end
  end

  // pop requests, round robin over classes with room
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_room[cls] = (32'(head_valid_q[cls]) + 32'(second_valid_q[cls]) + 32'(inflight_q[cls]))
          < PREFETCH_DEPTH;
      class_request[cls] = cbuf_egr_voq_nonempty[cls] && class_room[cls];
    end

    class_pick = '0;
    for (int step = NUM_CLASSES - 1; step >= 0; step--) begin
      logic [$clog2(NUM_CLASSES)-1:0] cls;
      cls = ($clog2(NUM_CLASSES))'((int'(class_ptr_q) + step) % NUM_CLASSES);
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
        class_ptr_d = (cls == NUM_CLASSES - 1) ? '0 : ($clog2(NUM_CLASSES))'(cls + 1);
      end
    end
    class_ptr_en  = cbuf_egr_desc_rd_gnt;
    class_granted = cbuf_egr_desc_rd_gnt ? class_pick : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_ptr_q <= '0;
    end else if (class_ptr_en) begin
      class_ptr_q <= class_ptr_d;
    end
  end

  // descriptors popped and not yet returned
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      inflight_d[cls] = inflight_q[cls] + PREFETCH_CNT_W'(class_granted[cls]) -
          PREFETCH_CNT_W'(class_return[cls]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_d;
    end
  end

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      prefetch_head_desc[cls] = head_q[cls].desc;
      prefetch_head_idx[cls] = head_q[cls].idx;
      prefetch_head_desc_next[cls] = head_d[cls].desc;
    end
  end

  assign prefetch_head_valid = head_valid_q;
  assign prefetch_head_load = head_load;
  assign prefetch_head_valid_next = head_valid_d;

endmodule

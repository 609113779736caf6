module kntb_cellbuf_desc_free
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
#(
    // smaller only in the formal harness
    parameter int unsigned DESCS = NUM_DESCS
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // one index taken per cycle
    input logic take,
    output kntb_desc_idx_t head_idx,

    // up to one index given back per source and cycle
    input logic [FREE_SOURCES-1:0] push_valid,
    input kntb_desc_idx_t [FREE_SOURCES-1:0] push_idx,

    output logic [DESC_CNT_W-1:0] free_count
);

  localparam int unsigned PUSH_CNT_W = $clog2(FREE_SOURCES + 1);
  localparam int unsigned POINTER_W = $clog2(DESCS);

  typedef logic [POINTER_W-1:0] pointer_t;

  kntb_desc_idx_t entry_q[DESCS];
  pointer_t head_q;
  pointer_t tail_q;
  logic [DESC_CNT_W-1:0] count_q;
  logic init_done_q;
  pointer_t init_idx_q;

  pointer_t push_index[FREE_SOURCES];
  logic [PUSH_CNT_W-1:0] push_count;

  // pushes are registered first, so the entry writes start at flops
  logic [FREE_SOURCES-1:0] push_valid_q;
  kntb_desc_idx_t [FREE_SOURCES-1:0] push_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= '0;
    end else begin
      push_valid_q <= push_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < FREE_SOURCES; source++) begin
      if (push_valid[source]) begin
        push_idx_q[source] <= push_idx[source];
      end
    end
  end

  always_comb begin
    logic [PUSH_CNT_W-1:0] offset;
    offset = '0;
    for (int source = 0; source < FREE_SOURCES; source++) begin
      push_index[source] = tail_q + POINTER_W'(offset);
      offset = offset + PUSH_CNT_W'(push_valid_q[source]);
    end
    push_count = offset;
  end

  // after reset every index is written once, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      init_done_q <= 1'b0;
      init_idx_q <= '0;
    end else if (!init_done_q) begin
      init_idx_q <= init_idx_q + POINTER_W'(1);
      if (init_idx_q == POINTER_W'(DESCS - 1)) begin
        init_done_q <= 1'b1;
        count_q <= DESC_CNT_W'(DESCS);
      end
    end else begin
      head_q  <= head_q + POINTER_W'(take);
      tail_q  <= tail_q + POINTER_W'(push_count);
      count_q <= count_q + DESC_CNT_W'(push_count) - DESC_CNT_W'(take);
    end
  end

  always_ff @(posedge clk) begin
    if (!init_done_q) begin
      entry_q[init_idx_q] <= kntb_desc_idx_t'(init_idx_q);
    end else begin
      for (int source = 0; source < FREE_SOURCES; source++) begin
        if (push_valid_q[source]) begin
          entry_q[push_index[source]] <= push_idx_q[source];
        end
      end
    end
  end

  assign head_idx   = entry_q[head_q];
  assign free_count = count_q;
  assign init_done  = init_done_q;

endmodule

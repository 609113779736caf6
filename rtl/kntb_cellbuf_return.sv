module kntb_cellbuf_return
  import kntb_pkg::*;
#(
    parameter  int unsigned PORT        = 0,
    localparam int unsigned DESC_BITS   = $bits(kntb_desc_t),
    localparam int unsigned DESC_CODE_W = DESC_BITS + kntb_secded_pkg::secded_hamming_w(DESC_BITS) + 1,
    localparam int unsigned QUEUE_W     = $clog2(NUM_PORTS * NUM_CLASSES)
) (
    input logic clk,
    input logic rst_n,

    // reads of the descriptor store in this cycle
    input logic pop_valid,
    input logic pop_read,
    input logic client_read,
    input kntb_port_t pop_client,
    input kntb_class_e pop_class,
    input logic [QUEUE_W-1:0] pop_queue,
    input kntb_desc_idx_t pop_idx,
    input logic walk_valid,
    input logic walk_answer_reads,
    input logic side_read,
    input kntb_desc_idx_t side_idx,
    input logic cells_read,
    input kntb_desc_idx_t cells_idx,
    input logic cells_part,
    input logic cells_bare,
    input logic link_error,

    // store data and the state of the descriptor read in the cycle before
    input logic [DESC_CODE_W-1:0] store_rd_code,
    output kntb_desc_idx_t p1_idx,
    input logic p1_reject,
    input logic p1_holds_cells,
    input logic [TLP_CELL_CNT_W-1:0] p1_lead,
    output logic p1_part,

    // walked and freed descriptors
    output logic p1_walk,
    output logic p1_side,
    output logic p1_cells_read,
    output logic walk_answer,
    output kntb_desc_idx_t walk_answer_idx,
    output logic internal_free,
    output kntb_desc_idx_t internal_free_idx,
    output logic list_valid,
    output logic list_side,
    output logic [MAX_TLP_CELLS-1:0][CELL_W-1:0] list_cells,
    output logic [TLP_CELL_CNT_W-1:0] list_first,
    output logic [NUM_PORTS-1:0] cbuf_egr_purged_posted,
    output logic walk_bar0_free,

    // return buses
    output logic [NUM_PORTS-1:0] cbuf_egr_desc_valid,
    output logic [NUM_PORTS-1:0] cbuf_egr_desc_empty,
    output kntb_class_e [NUM_PORTS-1:0] cbuf_egr_desc_class,
    output kntb_desc_idx_t [NUM_PORTS-1:0] cbuf_egr_desc_idx,
    output kntb_desc_t [NUM_PORTS-1:0] cbuf_egr_desc,
    output logic desc_corrected,
    output logic desc_uncorrectable
);

  typedef logic [QUEUE_W-1:0] queue_t;

  logic p1_valid;
  logic p1_read;
  kntb_port_t p1_client;
  kntb_class_e p1_class;
  queue_t p1_queue;
  logic p1_answer_reads;
  logic p1_link_error;
  logic p1_bare;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p1_read <= 1'b0;
      p1_walk <= 1'b0;
      p1_side <= 1'b0;
      p1_cells_read <= 1'b0;
      p1_part <= 1'b0;
      p1_bare <= 1'b0;
      p1_link_error <= 1'b0;
    end else begin
      p1_valid <= pop_valid;
      p1_read <= client_read;
      p1_walk <= walk_valid;
      p1_side <= side_read;
      p1_cells_read <= cells_read;
      p1_part <= cells_read && cells_part;
      p1_bare <= cells_read && cells_bare;
      p1_link_error <= link_error;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      p1_client <= pop_client;
      p1_class  <= pop_class;
    end
    if (pop_read || side_read || cells_read) begin
      p1_queue <= pop_queue;
      p1_idx <= side_read ? side_idx : cells_read ? cells_idx : pop_idx;
      p1_answer_reads <= walk_answer_reads;
    end
  end

  kntb_desc_t p1_desc;
  kntb_desc_t p1_answer;
  logic p1_corrected;
  logic p1_uncorrectable;

  kntb_secded_dec #(
      .DATA_W(DESC_BITS)
  ) u_desc_dec (
      .codeword     (store_rd_code),
      .data         (p1_desc),
      .corrected    (p1_corrected),
      .uncorrectable(p1_uncorrectable)
  );

  // the flag is read after the pop, because a popped descriptor is neither
  // answered nor enqueued in that cycle
  always_comb begin
    p1_answer = p1_desc;
    if (p1_reject) begin
      p1_answer.local_kind = LOCAL_REJECT_CA;
    end
  end

  // Walked and freed descriptors. A read in another port's queue is answered
  // from the local queue, every other descriptor is freed with its cells. A
  // partial free frees the leading cells alone, and a later free the rest.
  logic p1_queue_read;
  logic p1_queue_posted;
  kntb_port_t p1_queue_dest;
  logic p1_frees;
  logic p1_cells;

  always_comb begin
    p1_queue_dest   = '0;
    p1_queue_read   = 1'b0;
    p1_queue_posted = 1'b0;
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (p1_queue == queue_t'(dest * NUM_CLASSES + cls)) begin
          p1_queue_dest   = kntb_port_t'(dest);
          p1_queue_read   = cls == int'(CLS_NP);
          p1_queue_posted = cls == int'(CLS_P) && dest != PORT;
        end
      end
    end
    walk_answer = p1_walk && p1_queue_read && p1_answer_reads;
    walk_answer_idx = p1_idx;
    p1_frees = p1_side || (p1_cells_read && !p1_part) || (p1_walk && !walk_answer);
    p1_cells = p1_frees && p1_holds_cells && !p1_bare;
    internal_free = p1_frees;
    internal_free_idx = p1_idx;
  end

  assign list_valid = p1_cells || p1_part;
  assign list_side = p1_side;
  assign walk_bar0_free = p1_walk && !walk_answer
      && p1_queue == queue_t'(PORT * NUM_CLASSES + int'(LOCAL_QUEUE_CLASS))
      && p1_desc.local_kind == LOCAL_BAR0;
  // the release starts after the leading cells that a partial free took, so the list is not shifted
  assign list_cells = p1_desc.cells;
  assign list_first = p1_part ? '0 : p1_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbuf_egr_purged_posted <= '0;
    end else begin
      cbuf_egr_purged_posted <= (p1_walk && p1_queue_posted) ? NUM_PORTS'(1) << p1_queue_dest : '0;
    end
  end

  logic p2_corrected;
  logic p2_uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbuf_egr_desc_valid <= '0;
      p2_corrected <= 1'b0;
      p2_uncorrectable <= 1'b0;
    end else begin
      cbuf_egr_desc_valid <= p1_valid ? NUM_PORTS'(1) << p1_client : '0;
      p2_corrected <= (p1_read || p1_walk || p1_side || p1_cells_read) && p1_corrected;
      p2_uncorrectable <= (p1_read || p1_walk || p1_side || p1_cells_read) && p1_uncorrectable
          || p1_link_error;
    end
  end

  // one return bus per client
  always_ff @(posedge clk) begin
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (p1_valid && p1_client == kntb_port_t'(client)) begin
        cbuf_egr_desc_empty[client] <= !p1_read;
        cbuf_egr_desc_class[client] <= p1_class;
        cbuf_egr_desc_idx[client] <= p1_idx;
        cbuf_egr_desc[client] <= p1_answer;
      end
    end
  end

  assign desc_corrected = p2_corrected;
  assign desc_uncorrectable = p2_uncorrectable;

endmodule

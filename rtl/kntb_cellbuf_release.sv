module kntb_cellbuf_release
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // descriptors written by the enqueue stage
    input logic e1_advance,
    input kntb_enq_op_e e1_op,
    input kntb_desc_idx_t e1_idx,
    input kntb_port_t e1_dest,
    input kntb_class_e e1_class,
    input kntb_tlp_type_e e1_tlp_type,
    input logic [LEN_W-1:0] e1_length,

    // partial frees
    input logic [NUM_PORTS-1:0] free_part_f1,
    input kntb_desc_idx_t [NUM_PORTS-1:0] free_idx_f1,
    input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] free_lead_f1,
    input logic p1_part,
    input kntb_desc_idx_t p1_idx,

    // free list pushes
    input logic [FREE_SOURCES-1:0] free_push,
    input kntb_desc_idx_t [FREE_SOURCES-1:0] free_push_idx,

    // descriptor read in the cycle before
    output logic [TLP_CELL_CNT_W-1:0] p1_cells,
    output kntb_port_t p1_dest,
    output logic [TLP_CELL_CNT_W-1:0] p1_lead,

    // charges released by the pushes
    output logic [FREE_SOURCES-1:0] release_valid,
    output logic [FREE_SOURCES-1:0] release_desc,
    output kntb_class_e [FREE_SOURCES-1:0] release_credit_class,
    output logic [FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] release_cells,
    output kntb_port_t [FREE_SOURCES-1:0] release_dest,
    output kntb_class_e [FREE_SOURCES-1:0] release_queue_class,
    output logic [FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] split_release_cells,
    output logic [FREE_SOURCES-1:0] synth_release
);

  typedef struct packed {
    charge_e charge;
    kntb_class_e credit_class;
    logic [TLP_CELL_CNT_W-1:0] cells;
    kntb_port_t dest;
    kntb_class_e queue_class;
  } desc_meta_t;

  // cells a descriptor is charged for, from its own header
  function automatic logic [TLP_CELL_CNT_W-1:0] desc_cells(input kntb_tlp_type_e tlp_type,
                                                           input logic [LEN_W-1:0] length);
    logic [TLP_DATA_CREDIT_W-1:0] credits;
    credits = data_credits(length);
    return tlp_has_data(tlp_type) ? TLP_CELL_CNT_W'((10'(credits) + 10'd3) >> 2) : '0;
  endfunction

  desc_meta_t meta_q[NUM_DESCS];
  logic [TLP_CELL_CNT_W-1:0] lead_q[NUM_DESCS];

  // descriptor metadata; an answered descriptor keeps the destination and
  // class it was charged to until it is freed
  always_ff @(posedge clk) begin
    if (e1_advance && e1_op != ENQ_LINK && e1_op != ENQ_FREE) begin
      meta_q[e1_idx] <= '{
          charge:
          (
          e1_op == ENQ_HOLD
          ) ?
          CHARGE_SPLIT
          : (
          e1_op == ENQ_SYNTH
          ) ?
          CHARGE_SYNTH
          :
          CHARGE_CLASS,
          credit_class: tlp_class(e1_tlp_type),
          cells: desc_cells(e1_tlp_type, e1_length),
          dest: e1_dest,
          queue_class: e1_class
      };
    end
    if (p1_part) begin
      meta_q[p1_idx].cells <= meta_q[p1_idx].cells - lead_q[p1_idx];
    end
  end

  // leading cells a partial free gave back, cleared when the index is taken
  always_ff @(posedge clk) begin
    if (e1_advance && e1_op != ENQ_LINK && e1_op != ENQ_FREE) begin
      lead_q[e1_idx] <= '0;
    end
    for (int client = 0; client < NUM_PORTS; client++) begin
      if (free_part_f1[client]) begin
        lead_q[free_idx_f1[client]] <= free_lead_f1[client];
      end
    end
  end

  // Charges are released one cycle after the push. The leading cells of a
  // partial free are released on the internal source, whose push the same
  // cell list read excludes, and with the index that push would name.
  logic [FREE_SOURCES-1:0] release_push;
  logic [FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] release_amount;

  always_comb begin
    for (int source = 0; source < FREE_SOURCES; source++) begin
      release_push[source]   = free_push[source];
      release_amount[source] = meta_q[free_push_idx[source]].cells;
    end
    if (p1_part) begin
      release_push[INTERNAL_FREE]   = 1'b1;
      release_amount[INTERNAL_FREE] = lead_q[p1_idx];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid   <= '0;
      release_desc    <= '0;
      synth_release <= '0;
      split_release_cells <= '0;
    end else begin
      for (int source = 0; source < FREE_SOURCES; source++) begin
        release_valid[source] <= release_push[source]
            && meta_q[free_push_idx[source]].charge == CHARGE_CLASS;
        release_desc[source] <= free_push[source];
        synth_release[source] <= free_push[source]
            && meta_q[free_push_idx[source]].charge == CHARGE_SYNTH;
        split_release_cells[source] <= (release_push[source]
            && meta_q[free_push_idx[source]].charge == CHARGE_SPLIT)
            ? release_amount[source] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < FREE_SOURCES; source++) begin
      if (release_push[source]) begin
        release_credit_class[source] <= meta_q[free_push_idx[source]].credit_class;
        release_cells[source] <= release_amount[source];
        release_dest[source] <= meta_q[free_push_idx[source]].dest;
        release_queue_class[source] <= meta_q[free_push_idx[source]].queue_class;
      end
    end
  end

  assign p1_cells = meta_q[p1_idx].cells;
  assign p1_dest  = meta_q[p1_idx].dest;
  assign p1_lead  = lead_q[p1_idx];

endmodule

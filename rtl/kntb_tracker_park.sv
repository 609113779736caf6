module kntb_tracker_park
  import kntb_pkg::*;
#(
    parameter  int unsigned ENTRIES = TRK_ENTRIES,
    parameter  int unsigned DESCS   = NUM_DESCS,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // held descriptor reported by the ingress
    input logic append_valid,
    input logic [INDEX_W-1:0] append_entry,
    input kntb_desc_idx_t append_desc,

    // oldest held descriptor of one entry
    input logic [INDEX_W-1:0] head_entry,
    output logic head_valid,
    output kntb_desc_idx_t head_desc,
    input logic pop
);

  logic [ENTRIES-1:0] list_valid_q;
  kntb_desc_idx_t list_head_q[ENTRIES];
  kntb_desc_idx_t list_tail_q[ENTRIES];
  kntb_desc_idx_t next_q[DESCS];

  logic pop_fire;
  logic pop_last;
  logic append_to_empty;

  assign head_valid = list_valid_q[head_entry];
  assign head_desc = list_head_q[head_entry];
  assign pop_fire = pop && head_valid;
  assign pop_last = head_desc == list_tail_q[head_entry];
  assign append_to_empty = !list_valid_q[append_entry] ||
      (pop_fire && pop_last && head_entry == append_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= '0;
    end else begin
      if (pop_fire && pop_last) begin
        list_valid_q[head_entry] <= 1'b0;
      end
      if (append_valid) begin
        list_valid_q[append_entry] <= 1'b1;
      end
    end
  end

  // pointers are read only under their valid bit
  always_ff @(posedge clk) begin
    if (pop_fire && !pop_last) begin
      list_head_q[head_entry] <= next_q[head_desc];
    end
    if (append_valid) begin
      if (append_to_empty) begin
        list_head_q[append_entry] <= append_desc;
      end else begin
        next_q[list_tail_q[append_entry]] <= append_desc;
      end
      list_tail_q[append_entry] <= append_desc;
    end
  end

endmodule

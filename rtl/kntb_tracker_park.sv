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

    // oldest held descriptor of one entry, registered
    input logic [INDEX_W-1:0] head_entry,
    output logic head_valid,
    output kntb_desc_idx_t head_desc,
    input logic pop
);

  logic [ENTRIES-1:0] list_valid_q;
  kntb_desc_idx_t list_head_q[ENTRIES];
  kntb_desc_idx_t list_tail_q[ENTRIES];
  kntb_desc_idx_t next_q[DESCS];

  // The head of head_entry is kept in flops with this cycle's pop and append applied, so a pop
  // reaches the lists from flops only. It is the head of the entry in the cycle after
  // head_entry was selected, and the engine pops only from the second cycle on an entry.
  logic head_valid_q;
  kntb_desc_idx_t head_desc_q;
  logic head_last_q;
  logic pop_fire;
  logic pop_last;
  logic append_here;
  logic append_to_empty;
  logic valid_next;
  kntb_desc_idx_t desc_next;
  kntb_desc_idx_t tail_next;

  assign head_valid = head_valid_q;
  assign head_desc = head_desc_q;
  assign pop_fire = pop && head_valid_q;
  assign pop_last = head_last_q;
  assign append_here = append_valid && append_entry == head_entry;
  assign append_to_empty = !list_valid_q[append_entry] || (pop_fire && pop_last && append_here);

  always_comb begin
    valid_next = (list_valid_q[head_entry] && !(pop_fire && pop_last)) || append_here;
    desc_next = list_head_q[head_entry];
    if (pop_fire && !pop_last) begin
      desc_next = next_q[head_desc_q];
    end else if (append_here && append_to_empty) begin
      desc_next = append_desc;
    end
    tail_next = append_here ? append_desc : list_tail_q[head_entry];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (pop_fire && pop_last) begin
        list_valid_q[head_entry] <= 1'b0;
      end
      if (append_valid) begin
        list_valid_q[append_entry] <= 1'b1;
      end
      head_valid_q <= valid_next;
    end
  end

  // pointers are read only under their valid bit
  always_ff @(posedge clk) begin
    if (pop_fire && !pop_last) begin
      list_head_q[head_entry] <= next_q[head_desc_q];
    end
    if (append_valid) begin
      if (append_to_empty) begin
        list_head_q[append_entry] <= append_desc;
      end else begin
        next_q[list_tail_q[append_entry]] <= append_desc;
      end
      list_tail_q[append_entry] <= append_desc;
    end
    head_desc_q <= desc_next;
    head_last_q <= desc_next == tail_next;
  end

endmodule

module kntb_egress_alloc
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // tracker offer
  input logic [NUM_PORTS-1:0] trk_egr_avail,
  input logic [NUM_PORTS-1:0] trk_egr_avail_second,
  input logic [NUM_PORTS-1:0] trk_egr_avail_third,
  input kntb_trk_tag_t trk_egr_free_tag,
  input kntb_trk_tag_t trk_egr_second_tag,
  input kntb_trk_tag_t trk_egr_third_tag,
  input logic [NUM_PORTS-1:0] trk_egr_head_next,

  // granted head
  input logic sched_alloc_valid,
  input logic sched_alloc_internal,
  input kntb_port_t sched_alloc_source,
  input kntb_class_e sched_alloc_class,
  input kntb_desc_t head_alloc_desc,
  input kntb_read_span_t head_alloc_read_span,
  input kntb_reseg_piece_t head_alloc_piece,

  // offer as the grant sees it
  output logic [NUM_PORTS-1:0] alloc_sched_avail,
  output logic [NUM_PORTS-1:0] alloc_sched_head_next,
  output kntb_trk_tag_t alloc_issue_tag,

  output logic egr_trk_alloc_valid,
  output kntb_trk_entry_t egr_trk_alloc_entry,
  output logic egr_cbuf_split_take_valid,
  output logic [CELL_CNT_W-1:0] egr_cbuf_split_take_cells
);

  logic alloc_grant;
  (* keep *) logic alloc_valid_q;
  (* keep *) kntb_port_t alloc_source_q;
  logic alloc_older_valid_q;
  kntb_port_t alloc_older_source_q;
  logic [NUM_PORTS-1:0] alloc_pending;
  logic [NUM_PORTS-1:0] avail_q;
  logic [NUM_PORTS-1:0] avail_second_q;
  logic [NUM_PORTS-1:0] avail_third_q;
  logic [NUM_PORTS-1:0] head_next_q;
  kntb_trk_tag_t free_tag_q;
  kntb_trk_tag_t second_tag_q;
  kntb_trk_tag_t third_tag_q;

  // fields of the head that the tracker does not keep
  logic unused_fields;
  assign unused_fields = ^{head_alloc_desc, head_alloc_piece};

  // The tracker's offer is registered here and the allocation leaves a flop, so the tracker has
  // not seen the grants of the two cycles before. The grant then takes the FIFO entry and the
  // availability that leave room for them, and ignores head_next of their sources.
  // The grant reads its own copy of the valid and source, to keep the port load off the grant.
  assign alloc_grant = sched_alloc_valid && !sched_alloc_internal && (sched_alloc_class == CLS_NP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= '0;
      avail_second_q <= '0;
      avail_third_q <= '0;
      head_next_q <= '0;
      free_tag_q <= '0;
      second_tag_q <= '0;
      third_tag_q <= '0;
    end else begin
      avail_q <= trk_egr_avail;
      avail_second_q <= trk_egr_avail_second;
      avail_third_q <= trk_egr_avail_third;
      head_next_q <= trk_egr_head_next;
      free_tag_q <= trk_egr_free_tag;
      second_tag_q <= trk_egr_second_tag;
      third_tag_q <= trk_egr_third_tag;
    end
  end

  always_comb begin
    alloc_pending = '0;
    alloc_pending[alloc_older_source_q] = alloc_older_valid_q;
    alloc_pending[alloc_source_q] = alloc_pending[alloc_source_q] || alloc_valid_q;
  end

  assign alloc_sched_head_next = head_next_q & ~alloc_pending;

  always_comb begin
    case ({alloc_older_valid_q, alloc_valid_q})
      2'b00: begin
        alloc_sched_avail = avail_q;
        alloc_issue_tag = free_tag_q;
      end
      2'b11: begin
        alloc_sched_avail = avail_third_q;
        alloc_issue_tag = third_tag_q;
      end
      default: begin
        alloc_sched_avail = avail_second_q;
        alloc_issue_tag = second_tag_q;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= 1'b0;
      alloc_source_q <= '0;
      alloc_older_valid_q <= 1'b0;
      alloc_older_source_q <= '0;
      egr_trk_alloc_valid <= 1'b0;
      egr_trk_alloc_entry <= '0;
    end else begin
      alloc_valid_q <= alloc_grant;
      alloc_older_valid_q <= alloc_valid_q;
      alloc_older_source_q <= alloc_source_q;
      egr_trk_alloc_valid <= alloc_grant;
      if (alloc_grant) begin
        alloc_source_q <= sched_alloc_source;
        egr_trk_alloc_entry.source <= sched_alloc_source;
        egr_trk_alloc_entry.requester_id <= head_alloc_desc.requester_id;
        egr_trk_alloc_entry.tag <= head_alloc_desc.tag;
        egr_trk_alloc_entry.lower_addr <= head_alloc_read_span.lower_addr;
        egr_trk_alloc_entry.byte_count <= head_alloc_read_span.byte_count;
        egr_trk_alloc_entry.attr <= head_alloc_desc.attr;
        egr_trk_alloc_entry.tc <= head_alloc_desc.tc;
        egr_trk_alloc_entry.chain_first <= head_alloc_piece.chain_first;
        egr_trk_alloc_entry.chain_last <= head_alloc_piece.last;
        egr_trk_alloc_entry.sub_bytes <= head_alloc_piece.sub_bytes;
      end
    end
  end

  // reservation for the completions of a later sub-request
  // The take is registered on its way to the buffer, which therefore counts it one cycle after
  // the grant, and the scheduler also subtracts the take of the grant before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_cbuf_split_take_valid <= 1'b0;
      egr_cbuf_split_take_cells <= '0;
    end else begin
      egr_cbuf_split_take_valid <= alloc_grant && (head_alloc_piece.reserve_cells != '0) &&
          !alloc_sched_head_next[sched_alloc_source];
      egr_cbuf_split_take_cells <= head_alloc_piece.reserve_cells;
    end
  end

endmodule

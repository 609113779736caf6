module kntb_tracker
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned RESERVED = TRK_RESERVED_PER_SOURCE
) (
    input logic clk,
    input logic rst_n,
    input kntb_cfg_t regs_trk_cfg,

    // egress allocation
    output logic [NUM_PORTS-1:0] trk_egr_avail,
    output kntb_trk_tag_t trk_egr_free_tag,
    input logic egr_trk_alloc_valid,
    input kntb_trk_entry_t egr_trk_alloc_entry,

    // ingress completion lookup
    input logic ing_trk_lookup_valid,
    output logic trk_ing_lookup_ready,
    input kntb_tlp_hdr_t ing_trk_lookup_hdr,
    output logic trk_ing_result_valid,
    output kntb_trk_result_t trk_ing_result,

    output kntb_err_event_t trk_regs_err
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned SOURCES = NUM_PORTS - 1;
  localparam int unsigned SHARED = ENTRIES - SOURCES * RESERVED;
  localparam int unsigned ENTRY_W = $bits(kntb_trk_entry_t);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PTR_W-1:0] pointer_t;
  typedef logic [COUNT_W-1:0] count_t;

  if (PORT >= NUM_PORTS) begin : g_port_check
    $error("kntb_tracker: PORT %0d out of range", PORT);
  end
  if (ENTRIES != (1 << INDEX_W) || ENTRIES > (1 << TRK_W)) begin : g_entries_check
    $error("kntb_tracker: ENTRIES %0d must be a power of two up to %0d", ENTRIES, 1 << TRK_W);
  end
  if (SOURCES * RESERVED >= ENTRIES) begin : g_reserved_check
    $error("kntb_tracker: RESERVED %0d leaves no shared entry", RESERVED);
  end

  kntb_trk_status_t status_q[ENTRIES];
  kntb_trk_tag_t free_fifo_q[ENTRIES];
  pointer_t free_rd_ptr_q;
  pointer_t free_wr_ptr_q;
  count_t source_used_q[NUM_PORTS];
  count_t shared_used_q;
  logic [NUM_PORTS-1:0] avail_q;
  logic lookup_ready_q;

  // allocation
  kntb_trk_tag_t alloc_tag;
  index_t alloc_index;
  logic alloc_fire;
  kntb_port_t alloc_source;

  assign alloc_tag = free_fifo_q[free_rd_ptr_q[INDEX_W-1:0]];
  assign alloc_index = alloc_tag.index[INDEX_W-1:0];
  assign alloc_fire = egr_trk_alloc_valid;
  assign alloc_source = egr_trk_alloc_entry.source;

  assign trk_egr_avail = avail_q;
  assign trk_egr_free_tag = alloc_tag;

  // lookup accept
  logic   lookup_fire;
  index_t lookup_index;
  logic   lookup_in_range;

  assign trk_ing_lookup_ready = lookup_ready_q;
  assign lookup_fire = ing_trk_lookup_valid && lookup_ready_q;
  assign lookup_index = ing_trk_lookup_hdr.tag[INDEX_W-1:0];

  if (INDEX_W < TRK_W) begin : g_index_range
    assign lookup_in_range = ing_trk_lookup_hdr.tag[TRK_W-1:INDEX_W] == '0;
  end else begin : g_index_full
    assign lookup_in_range = 1'b1;
  end

  // static fields
  kntb_trk_entry_t ram_entry_l1;

  kntb_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .clk    (clk),
      .rd_en  (lookup_fire),
      .rd_addr(lookup_index),
      .rd_data(ram_entry_l1),
      .wr_en  (alloc_fire),
      .wr_addr(alloc_index),
      .wr_data(egr_trk_alloc_entry)
  );

  // lookup stage 1
  logic lookup_valid_l1;
  // the tag, byte count, length, lower address and status are read
  /* verilator lint_off UNUSEDSIGNAL */
  kntb_tlp_hdr_t lookup_hdr_l1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lookup_usable_l1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_l1 <= 1'b0;
    end else begin
      lookup_valid_l1 <= lookup_fire;
    end
  end

  // a read of an entry written in the same cycle returns undefined data, so such a lookup misses
  always_ff @(posedge clk) begin
    if (lookup_fire) begin
      lookup_hdr_l1 <= ing_trk_lookup_hdr;
      lookup_usable_l1 <= lookup_in_range && !(alloc_fire && alloc_index == lookup_index);
    end
  end

  // match
  index_t index_l1;
  kntb_trk_status_t status_l1;
  logic [TRK_GEN_W-1:0] tag_generation_l1;
  logic [BC_W-1:0] span_l1;
  logic completion_ok_l1;
  logic generation_ok_l1;
  logic hit_l1;
  logic last_l1;
  logic release_l1;
  logic [BC_W-1:0] remaining_next_l1;

  assign index_l1 = lookup_hdr_l1.tag[INDEX_W-1:0];
  assign status_l1 = status_q[index_l1];
  assign tag_generation_l1 = lookup_hdr_l1.tag[TAG_W-1:TRK_W];
  assign span_l1 = trk_payload_span(lookup_hdr_l1.length, lookup_hdr_l1.lower_addr[1:0]);

  // an 8-bit tag carries no generation and matches by index alone
  assign generation_ok_l1 = tag_generation_l1 == '0 || tag_generation_l1 == status_l1.generation;
  assign completion_ok_l1 = lookup_hdr_l1.tlp_type == TLP_CPLD ||
      (lookup_hdr_l1.tlp_type == TLP_CPL && lookup_hdr_l1.cpl_status != CPL_SC);

  assign hit_l1 = lookup_valid_l1 && lookup_usable_l1 && status_l1.state == TRK_ACTIVE &&
      generation_ok_l1 && completion_ok_l1 && lookup_hdr_l1.byte_count == status_l1.remaining;
  assign last_l1 = lookup_hdr_l1.cpl_status != CPL_SC || lookup_hdr_l1.byte_count <= span_l1;
  assign release_l1 = hit_l1 && last_l1;
  assign remaining_next_l1 = lookup_hdr_l1.byte_count - span_l1;

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        status_q[entry] <= '{state: TRK_FREE, generation: TRK_GEN_FIRST, default: '0};
      end
    end else begin
      if (alloc_fire) begin
        status_q[alloc_index] <= '{
            state: TRK_ACTIVE,
            generation: alloc_tag.generation,
            source: alloc_source,
            remaining: egr_trk_alloc_entry.byte_count,
            default: '0
        };
      end
      if (hit_l1) begin
        if (last_l1) begin
          status_q[index_l1].state <= TRK_FREE;
        end else begin
          status_q[index_l1].remaining <= remaining_next_l1;
        end
      end
    end
  end

  // free fifo
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        free_fifo_q[entry] <= '{generation: TRK_GEN_FIRST, index: TRK_W'(entry)};
      end
      free_rd_ptr_q <= '0;
      free_wr_ptr_q <= pointer_t'(ENTRIES);
    end else begin
      if (alloc_fire) begin
        free_rd_ptr_q <= free_rd_ptr_q + 1'b1;
      end
      if (release_l1) begin
        free_fifo_q[free_wr_ptr_q[INDEX_W-1:0]] <= '{
            generation: trk_next_generation(status_l1.generation),
            index: TRK_W'(index_l1)
        };
        free_wr_ptr_q <= free_wr_ptr_q + 1'b1;
      end
    end
  end

  // reservations
  // Every comparison is made on registered counts against constants, and the allocation and
  // release of the cycle only select among them, to keep the counter adders off the avail path.
  logic [NUM_PORTS-1:0] source_inc;
  logic [NUM_PORTS-1:0] source_dec;
  logic [NUM_PORTS-1:0] source_below_next;
  logic [NUM_PORTS-1:0] source_above;
  logic [NUM_PORTS-1:0] source_at_or_above;
  logic shared_inc;
  logic shared_dec;
  logic shared_below_next;

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      source_inc[source] = alloc_fire && alloc_source == kntb_port_t'(source) &&
          !(release_l1 && status_l1.source == kntb_port_t'(source));
      source_dec[source] = release_l1 && status_l1.source == kntb_port_t'(source) &&
          !(alloc_fire && alloc_source == kntb_port_t'(source));
      source_above[source] = source_used_q[source] > count_t'(RESERVED);
      source_at_or_above[source] = source_used_q[source] >= count_t'(RESERVED);
      if (source_inc[source]) begin
        source_below_next[source] = source_used_q[source] < count_t'(RESERVED) - 1'b1 &&
            source_used_q[source] < count_t'(RESERVED);
      end else if (source_dec[source]) begin
        source_below_next[source] = source_used_q[source] <= count_t'(RESERVED);
      end else begin
        source_below_next[source] = source_used_q[source] < count_t'(RESERVED);
      end
    end
    shared_inc = |(source_inc & source_at_or_above);
    shared_dec = |(source_dec & source_above);
    if (shared_inc && !shared_dec) begin
      shared_below_next = shared_used_q < count_t'(SHARED) - 1'b1 &&
          shared_used_q < count_t'(SHARED);
    end else if (shared_dec && !shared_inc) begin
      shared_below_next = shared_used_q <= count_t'(SHARED);
    end else begin
      shared_below_next = shared_used_q < count_t'(SHARED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        source_used_q[source] <= '0;
      end
      shared_used_q <= '0;
      avail_q <= '0;
      lookup_ready_q <= 1'b0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (source_inc[source]) begin
          source_used_q[source] <= source_used_q[source] + 1'b1;
        end else if (source_dec[source]) begin
          source_used_q[source] <= source_used_q[source] - 1'b1;
        end
        avail_q[source] <= source != PORT && (source_below_next[source] || shared_below_next);
      end
      if (shared_inc && !shared_dec) begin
        shared_used_q <= shared_used_q + 1'b1;
      end else if (shared_dec && !shared_inc) begin
        shared_used_q <= shared_used_q - 1'b1;
      end
      lookup_ready_q <= 1'b1;
    end
  end

  // result
  logic result_valid_q;
  kntb_trk_result_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= lookup_valid_l1;
    end
  end

  // restored fields are zeroed on a miss, because the static read may be undefined then
  always_ff @(posedge clk) begin
    if (lookup_valid_l1) begin
      result_q.hit <= hit_l1;
      result_q.source <= hit_l1 ? ram_entry_l1.source : '0;
      result_q.requester_id <= hit_l1 ? ram_entry_l1.requester_id : '0;
      result_q.tag <= hit_l1 ? ram_entry_l1.tag : '0;
      result_q.byte_count <= lookup_hdr_l1.byte_count;
      result_q.lower_addr <= lookup_hdr_l1.lower_addr;
      result_q.last <= hit_l1 && last_l1;
    end
  end

  assign trk_ing_result_valid = result_valid_q;
  assign trk_ing_result = result_q;
  // a miss is logged once, by the ingress that drops the completion; timeouts will use this port
  assign trk_regs_err = '0;

  // Static lower address, byte count, attributes and traffic class, and the age and successor
  // fields, serve the timeout and split-read paths and are not read yet.
  logic unused_fields;
  assign unused_fields = ^{regs_trk_cfg, ram_entry_l1.lower_addr, ram_entry_l1.byte_count,
                           ram_entry_l1.attr, ram_entry_l1.tc, status_l1.age,
                           status_l1.has_successor, status_l1.successor};

endmodule

module kntb_xlate
  import kntb_pkg::*;
  import kntb_ingress_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // only the window fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input kntb_port_regs_t regs_xlate_port,
    /* verilator lint_on UNUSEDSIGNAL */

    // segment table access from the register file
    input kntb_table_wr_t regs_ing_seg_wr,
    input logic regs_ing_seg_rd_req,
    input logic [SEG_W-1:0] regs_ing_seg_rd_index,
    output logic ing_regs_seg_rd_valid,
    output logic [63:0] ing_regs_seg_rd_data,

    // first lookup stage: segment read of a header entering the second stage
    input logic [ADDR_W-1:0] lookup_xlate_first_addr,
    output logic [SEG_W-1:0] xlate_lookup_first_segment,
    input logic lookup_xlate_first_read,
    output logic xlate_lookup_steal,

    // second lookup stage
    input logic lookup_xlate_second_hold,
    input logic [SEG_W-1:0] lookup_xlate_second_segment,
    input logic [ADDR_W-1:0] lookup_xlate_second_addr,
    input logic lookup_xlate_second_bar2,
    input logic lookup_xlate_second_cross,
    output logic xlate_lookup_hit,
    output kntb_port_t xlate_lookup_peer,
    output logic [ADDR_W-1:0] xlate_lookup_addr
);

  logic [5:0] slot_log2;
  logic [5:0] segment_log2;
  logic [ADDR_W-1:0] slot_mask;
  logic [ADDR_W-1:0] segment_mask;

  logic readback_pending;
  logic [SEG_W-1:0] readback_index;
  logic [READBACK_WAIT_W-1:0] readback_wait;
  logic readback_grant;
  logic readback_grant_q;

  logic ram_rd_en;
  logic [SEG_W-1:0] ram_rd_addr;
  logic [63:0] ram_rd_data;
  logic collide_q;
  logic [63:0] bypass_data_q;
  kntb_segment_t segment_entry;
  logic [BAR4_SEGMENTS-1:0] segment_valid_q;
  logic [BAR4_SEGMENTS-1:0] segment_loaded_q;
  logic readback_loaded_q;
  logic segment_valid_rd_q;
  logic valid_second;
  logic valid_first;
  logic valid_readback;
  logic valid_rd_next;
  // only the valid bit of a written entry is kept in flops
  /* verilator lint_off UNUSEDSIGNAL */
  kntb_segment_t segment_written;
  /* verilator lint_on UNUSEDSIGNAL */

  // window sizes, clamped to the legal range
  always_comb begin
    slot_log2 = regs_xlate_port.bar2_slot_log2;
    if (slot_log2 < 6'(BAR2_SLOT_LOG2_MIN)) slot_log2 = 6'(BAR2_SLOT_LOG2_MIN);
    if (slot_log2 > 6'(BAR2_SLOT_LOG2_MAX)) slot_log2 = 6'(BAR2_SLOT_LOG2_MAX);
    segment_log2 = {1'b0, regs_xlate_port.bar4_segment_log2};
    if (segment_log2 < 6'(BAR4_SEG_LOG2_MIN)) segment_log2 = 6'(BAR4_SEG_LOG2_MIN);
    if (segment_log2 > 6'(BAR4_SEG_LOG2_MAX)) segment_log2 = 6'(BAR4_SEG_LOG2_MAX);
    slot_mask = low_mask(slot_log2);
    segment_mask = low_mask(segment_log2);
  end

  assign xlate_lookup_first_segment = SEG_W'(lookup_xlate_first_addr >> segment_log2);

  // read port: a held header first, then a new header, then the read-back
  assign xlate_lookup_steal = readback_pending &&
      (readback_wait >= READBACK_WAIT_W'(READBACK_WAIT_MAX)) && !lookup_xlate_second_hold;
  assign readback_grant = readback_pending && !lookup_xlate_second_hold && !lookup_xlate_first_read;

  always_comb begin
    ram_rd_en = 1'b1;
    if (lookup_xlate_second_hold) begin
      ram_rd_addr = lookup_xlate_second_segment;
    end else if (lookup_xlate_first_read) begin
      ram_rd_addr = xlate_lookup_first_segment;
    end else if (readback_pending) begin
      ram_rd_addr = readback_index;
    end else begin
      ram_rd_en   = 1'b0;
      ram_rd_addr = xlate_lookup_first_segment;
    end
  end

  kntb_ram_1r1w #(
      .DEPTH(BAR4_SEGMENTS),
      .WIDTH(64)
  ) u_segment_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (regs_ing_seg_wr.valid),
      .wr_addr(regs_ing_seg_wr.index),
      .wr_data(regs_ing_seg_wr.entry)
  );

  // a read of the entry written in the same cycle returns the new entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collide_q <= 1'b0;
    end else begin
      collide_q <= ram_rd_en && regs_ing_seg_wr.valid && (regs_ing_seg_wr.index == ram_rd_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (regs_ing_seg_wr.valid) begin
      bypass_data_q <= regs_ing_seg_wr.entry;
    end
  end

  assign segment_written = regs_ing_seg_wr.entry;

  // The table RAM is not reset, so the valid bits live in flops and overrule the RAM copy.
  // the bit is read at all three candidate addresses and selected last, because the
  // choice of address depends on the stage advance that arrives late in the cycle.
  always_comb begin
    valid_second = segment_valid_q[lookup_xlate_second_segment];
    valid_first = segment_valid_q[xlate_lookup_first_segment];
    valid_readback = segment_valid_q[readback_index];
    if (lookup_xlate_second_hold) begin
      valid_rd_next = valid_second;
    end else if (lookup_xlate_first_read) begin
      valid_rd_next = valid_first;
    end else if (readback_pending) begin
      valid_rd_next = valid_readback;
    end else begin
      valid_rd_next = segment_valid_rd_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_valid_q <= '0;
      segment_loaded_q <= '0;
      segment_valid_rd_q <= 1'b0;
      readback_loaded_q <= 1'b0;
    end else begin
      if (regs_ing_seg_wr.valid) begin
        segment_valid_q[regs_ing_seg_wr.index] <= segment_written.valid;
        segment_loaded_q[regs_ing_seg_wr.index] <= 1'b1;
      end
      segment_valid_rd_q <= valid_rd_next;
      readback_loaded_q <= segment_loaded_q[readback_index];
    end
  end

  always_comb begin
    segment_entry = collide_q ? bypass_data_q : ram_rd_data;
    segment_entry.valid = collide_q ? segment_entry.valid : segment_valid_rd_q;
  end

  // read-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_pending <= 1'b0;
      readback_index <= '0;
      readback_wait <= '0;
      readback_grant_q <= 1'b0;
    end else begin
      readback_grant_q <= readback_grant;
      if (regs_ing_seg_rd_req) begin
        readback_pending <= 1'b1;
        readback_index <= regs_ing_seg_rd_index;
        readback_wait <= '0;
      end else if (readback_grant) begin
        readback_pending <= 1'b0;
      end else if (readback_pending && !(&readback_wait)) begin
        readback_wait <= readback_wait + 1'b1;
      end
    end
  end

  assign ing_regs_seg_rd_valid = readback_grant_q;
  // an entry not written since reset reads as zero, because the ram keeps no reset value
  assign ing_regs_seg_rd_data  = (collide_q || readback_loaded_q) ? segment_entry : '0;

  // translation
  always_comb begin
    logic [1:0] slot;
    logic [ADDR_W-1:0] slot_base;
    logic [ADDR_W-1:0] segment_base;
    logic last_page_of_slot;
    logic last_page_of_segment;

    slot = 2'(lookup_xlate_second_addr >> slot_log2);
    slot_base = {regs_xlate_port.bar2_window_base[slot], BAR2_SLOT_LOG2_MIN'(0)};
    segment_base = {segment_entry.base, PAGE_LOG2'(0)};
    last_page_of_slot = &(lookup_xlate_second_addr[ADDR_W-1:PAGE_LOG2] |
        ~slot_mask[ADDR_W-1:PAGE_LOG2]);
    last_page_of_segment = &(lookup_xlate_second_addr[ADDR_W-1:PAGE_LOG2] |
        ~segment_mask[ADDR_W-1:PAGE_LOG2]);

    if (lookup_xlate_second_bar2) begin
      xlate_lookup_peer = slot;
      xlate_lookup_addr = (slot_base & ~slot_mask) | (lookup_xlate_second_addr & slot_mask);
      xlate_lookup_hit = regs_xlate_port.bar2_window_enable[slot] && (slot != PORT_W'(PORT)) &&
          !(lookup_xlate_second_cross && last_page_of_slot);
    end else begin
      xlate_lookup_peer = segment_entry.peer;
      xlate_lookup_addr = (segment_base & ~segment_mask) |
          (lookup_xlate_second_addr & segment_mask);
      xlate_lookup_hit = segment_entry.valid && (segment_entry.peer != PORT_W'(PORT)) &&
          !(lookup_xlate_second_cross && last_page_of_segment);
    end
  end

endmodule

module kntb_reseg_tail
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // lookup by the tracker entry of the head
  input logic cpl_tail_lookup,
  input logic [TRK_W-1:0] cpl_tail_lookup_entry,
  input logic [TAG_W-1:0] cpl_tail_lookup_tag,
  output logic tail_cpl_hit,
  output logic tail_cpl_orphan,
  output kntb_reseg_tail_t tail_cpl_tail,
  output logic [CPL_DW_W-1:0] tail_cpl_own_limit,
  output logic [CPL_DW_W-1:0] tail_cpl_own_first,

  // lookup ahead for the next head
  input logic [TRK_W-1:0] cpl_tail_ahead_entry,
  input logic [TAG_W-1:0] cpl_tail_ahead_tag,
  output logic tail_cpl_ahead_hit,
  output logic tail_cpl_ahead_orphan,

  // write, join and orphan
  input logic cpl_tail_write,
  input logic [TRK_W-1:0] cpl_tail_write_entry,
  input kntb_reseg_tail_t cpl_tail_write_tail,
  input logic [CPL_DW_W-1:0] cpl_tail_write_own_limit,
  input logic [CPL_DW_W-1:0] cpl_tail_write_own_first,
  input logic cpl_tail_join,
  input logic cpl_tail_orphan,
  input logic [TRK_W-1:0] cpl_tail_join_entry,

  // frees toward the source buffer
  input logic sched_reseg_flush,
  input logic sched_reseg_tail_taken,
  input logic issue_reseg_part_busy,
  output logic reseg_tail_free_valid,
  output kntb_desc_idx_t reseg_tail_free_idx,
  output logic reseg_tail_held
);

  localparam int unsigned WORD_W = $bits(kntb_reseg_tail_t) + 2 * CPL_DW_W;

  logic [TRK_ENTRIES-1:0] valid_q;
  logic [TRK_ENTRIES-1:0] orphan_q;
  logic [TRK_ENTRIES-1:0][TAG_W-1:0] tag_q;
  logic [TRK_ENTRIES-1:0][DESC_W-1:0] idx_q;
  logic [WORD_W-1:0] read_word;
  logic [TRK_ENTRIES-1:0] orphan_pick;
  logic [TRK_ENTRIES-1:0] held_pick;
  logic orphan_found;
  logic [TRK_W-1:0] orphan_entry;
  logic held_found;
  logic [TRK_W-1:0] held_entry;
  logic free_valid_q;
  logic free_orphan_q;
  logic [TRK_W-1:0] free_entry_q;
  logic free_take;
  logic take_q;
  logic [TRK_W-1:0] take_entry_q;
  logic orphan_q_set;
  logic [TRK_W-1:0] orphan_entry_q;
  logic lookup_orphan;
  logic write_q;
  logic [TRK_W-1:0] write_entry_q;
  logic [WORD_W-1:0] write_word_q;
  logic join_clear_q;
  logic [TRK_W-1:0] join_entry_q;
  logic pending_write;
  logic clearing;
  logic stored_hit;
  logic pending_hit;
  logic bypass_q;
  logic free_live;
  logic [WORD_W-1:0] bypass_word_q;
  kntb_reseg_tail_t write_tail;
  logic ahead_hit_q;
  logic ahead_orphan_q;
  logic [TRK_W-1:0] ahead_entry_q;
  logic [TAG_W-1:0] ahead_tag_q;

  // an orphan is marked a cycle after the head leaves, so the lookup treats its entry as an orphan
  // until then to keep a later head of the read off the tail
  assign lookup_orphan = orphan_q[cpl_tail_lookup_entry] ||
      (orphan_q_set && (orphan_entry_q == cpl_tail_lookup_entry));
  assign tail_cpl_orphan = lookup_orphan;

  // writes and join clears land a cycle after the grant, so the grant reaches two flops and not
  // the entry decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      join_clear_q <= 1'b0;
    end else begin
      write_q <= cpl_tail_write;
      join_clear_q <= cpl_tail_join;
    end
  end

  always_ff @(posedge clk) begin
    write_entry_q <= cpl_tail_write_entry;
    write_word_q <= {cpl_tail_write_tail, cpl_tail_write_own_limit, cpl_tail_write_own_first};
    join_entry_q <= cpl_tail_join_entry;
  end

  assign write_tail = write_word_q[WORD_W-1-:$bits(kntb_reseg_tail_t)];
  assign pending_write = write_q && (write_entry_q == cpl_tail_lookup_entry);
  assign clearing = join_clear_q && (join_entry_q == cpl_tail_lookup_entry);
  assign stored_hit = valid_q[cpl_tail_lookup_entry] && !clearing &&
      (tag_q[cpl_tail_lookup_entry] == cpl_tail_lookup_tag);
  assign pending_hit = write_tail.tag == cpl_tail_lookup_tag;
  assign tail_cpl_hit = !lookup_orphan && (pending_write ? pending_hit : stored_hit);

  // the registered lookup ahead takes in the write, join clear and orphan of the next cycle, which
  // its read could not see
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_hit_q <= 1'b0;
      ahead_orphan_q <= 1'b0;
      ahead_entry_q <= '0;
      ahead_tag_q <= '0;
    end else begin
      ahead_entry_q <= cpl_tail_ahead_entry;
      ahead_tag_q <= cpl_tail_ahead_tag;
      ahead_orphan_q <= orphan_q[cpl_tail_ahead_entry] ||
          (orphan_q_set && (orphan_entry_q == cpl_tail_ahead_entry));
      if (write_q && (write_entry_q == cpl_tail_ahead_entry)) begin
        ahead_hit_q <= write_tail.tag == cpl_tail_ahead_tag;
      end else begin
        ahead_hit_q <= valid_q[cpl_tail_ahead_entry] &&
            !(join_clear_q && (join_entry_q == cpl_tail_ahead_entry)) &&
            (tag_q[cpl_tail_ahead_entry] == cpl_tail_ahead_tag);
      end
    end
  end

  always_comb begin
    tail_cpl_ahead_orphan = ahead_orphan_q || (orphan_q_set && (orphan_entry_q == ahead_entry_q));
    if (write_q && (write_entry_q == ahead_entry_q)) begin
      tail_cpl_ahead_hit = write_tail.tag == ahead_tag_q;
    end else begin
      tail_cpl_ahead_hit = ahead_hit_q && !(join_clear_q && (join_entry_q == ahead_entry_q));
    end
  end

  // tail fields
  kntb_ram_1r1w #(
      .DEPTH(TRK_ENTRIES),
      .WIDTH(WORD_W)
  ) u_tail_ram (
      .clk    (clk),
      .rd_en  (cpl_tail_lookup),
      .rd_addr(cpl_tail_lookup_entry),
      .rd_data(read_word),
      .wr_en  (write_q),
      .wr_addr(write_entry_q),
      .wr_data(write_word_q)
  );

  // a word written in the cycle it is read comes from the bypass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else if (cpl_tail_lookup) begin
      bypass_q <= pending_write;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_tail_lookup && pending_write) begin
      bypass_word_q <= write_word_q;
    end
  end

  assign {tail_cpl_tail, tail_cpl_own_limit, tail_cpl_own_first} = bypass_q ? bypass_word_q :
      read_word;

  // tail frees
  // the take arrives late from the egress and is registered before it clears its entry, so the
  // pick of a take cycle is not offered and a tail leaves at most every other cycle
  assign free_take = reseg_tail_free_valid && sched_reseg_tail_taken;

  // a pick whose entry is cleared or being cleared is not offered, to avoid freeing the
  // descriptor twice
  always_comb begin
    orphan_pick = orphan_q;
    held_pick = valid_q;
    if (take_q) begin
      orphan_pick[take_entry_q] = 1'b0;
      held_pick[take_entry_q] = 1'b0;
    end
    if (join_clear_q) begin
      orphan_pick[join_entry_q] = 1'b0;
      held_pick[join_entry_q] = 1'b0;
    end
  end

  // lowest entry of each kind
  assign {orphan_found, orphan_entry} = lowest_entry(orphan_pick);
  assign {held_found, held_entry} = lowest_entry(held_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      take_entry_q <= '0;
      free_valid_q <= 1'b0;
      free_orphan_q <= 1'b0;
      free_entry_q <= '0;
      orphan_q_set <= 1'b0;
      orphan_entry_q <= '0;
    end else begin
      take_q <= free_take;
      take_entry_q <= free_entry_q;
      free_valid_q <= orphan_found || held_found;
      free_orphan_q <= orphan_found;
      free_entry_q <= orphan_found ? orphan_entry : held_entry;
      orphan_q_set <= cpl_tail_orphan;
      orphan_entry_q <= cpl_tail_join_entry;
    end
  end

  // no tail is offered while a partial free of this source is owed, because that free must reach
  // the buffer first by another path
  assign free_live = valid_q[free_entry_q] && !(join_clear_q && (join_entry_q == free_entry_q));
  assign reseg_tail_free_valid = free_valid_q && !take_q && free_live &&
      (free_orphan_q || sched_reseg_flush) && !issue_reseg_part_busy;
  assign reseg_tail_free_idx = idx_q[free_entry_q];
  assign reseg_tail_held = (|valid_q) || write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      orphan_q <= '0;
    end else begin
      if (join_clear_q) begin
        valid_q[join_entry_q] <= 1'b0;
      end
      if (orphan_q_set) begin
        orphan_q[orphan_entry_q] <= 1'b1;
      end
      if (take_q) begin
        valid_q[take_entry_q] <= 1'b0;
        orphan_q[take_entry_q] <= 1'b0;
      end
      if (write_q) begin
        valid_q[write_entry_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_q) begin
      tag_q[write_entry_q] <= write_tail.tag;
      idx_q[write_entry_q] <= write_tail.idx;
    end
  end

  logic unused_write;
  assign unused_write = ^write_tail;

endmodule

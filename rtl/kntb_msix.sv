module kntb_msix
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input kntb_port_cfg_t ctl_msix_port_cfg,

  // requests of the register file, one slot each
  input logic regs_msix_req_valid,
  input kntb_msix_req_t regs_msix_req,
  output logic msix_regs_credit,

  // posted enqueue counts of every source toward this port
  input kntb_seq_t [NUM_PORTS-1:0] ing_msix_posted_enq_seq,

  // internal source toward the egress of this port
  output logic msix_egr_valid,
  output kntb_internal_tlp_t msix_egr_tlp,
  input logic egr_msix_pop,

  // own port fenced by containment, or unavailable to the other ports
  input logic ctn_msix_fenced,
  input logic ctn_msix_unavail,

  // purge of a contained or blocked port, with the posted writes the egress has retired
  input logic [NUM_PORTS-1:0] ctn_msix_purge,
  input logic [NUM_PORTS-1:0] ctn_msix_purge_fence,
  input kntb_seq_t [NUM_PORTS-1:0] egr_msix_retired_seq,

  // interrupt write toward the own host dropped by a purge
  output logic msix_regs_write_drop
);

  localparam int unsigned SLOT_W = $clog2(MSIX_SLOTS);
  localparam logic [NUM_PORTS-1:0] OWN_PORT = NUM_PORTS'(1) << PORT;

  if (PORT >= NUM_PORTS) begin : g_port_check
    $error("kntb_msix: PORT %0d out of range", PORT);
  end

  logic req_valid_q;
  kntb_msix_req_t req_q;
  kntb_internal_tlp_t built;
  logic credit_q;
  logic fenced_q;
  logic head_valid;
  logic head_mark;
  logic drop;
  logic queue_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      req_valid_q <= regs_msix_req_valid;
      if (regs_msix_req_valid) begin
        req_q <= regs_msix_req;
      end
    end
  end

  // the stamp is taken after the register write that raised the vector has executed, so it
  // covers every posted write that was enqueued ahead of that write
  always_comb begin
    built.hdr = '0;
    built.hdr.tlp_type = TLP_MWR;
    built.hdr.addr = {req_q.addr, 2'b00};
    built.hdr.requester_id = ctl_msix_port_cfg.bdf;
    built.hdr.length = LEN_W'(1);
    built.hdr.first_be = '1;
    built.data = {32'd0, req_q.data};
    built.stamp = ing_msix_posted_enq_seq;
  end

  // own port fenced, registered as in the egress of this port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_q <= 1'b0;
    end else begin
      fenced_q <= ctn_msix_fenced;
    end
  end

  // queue with a valid and a mark bit per slot
  kntb_internal_tlp_t slot_mem[MSIX_SLOTS];
  logic [MSIX_SLOTS-1:0] slot_valid_q;
  logic [MSIX_SLOTS-1:0] slot_mark_q;
  logic [SLOT_W-1:0] wr_ptr_q;
  logic [SLOT_W-1:0] rd_ptr_q;

  // purge marks
  // mark a write whose stamp for the purged port lies in its outstanding window, because the
  // egress holds exactly those unmet in the next cycle. A block purge of a peer frees no posted write.
  logic [NUM_PORTS-1:0] purge_q;
  logic [NUM_PORTS-1:0] purge_fence_q;
  logic [NUM_PORTS-1:0] mark_purge;
  logic [MSIX_SLOTS-1:0] slot_hit;
  logic built_hit;

  // own block
  // A block purge of this port frees every posted write toward it, and the egress keeps freeing
  // those that reach their queues later until the release. Writes are therefore marked against
  // every peer from the purge until the port is available again.
  logic unavail_q;
  logic block_start;
  logic block_q;

  assign block_start = purge_q[PORT] && !purge_fence_q[PORT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unavail_q <= 1'b0;
      block_q <= 1'b0;
    end else begin
      unavail_q <= ctn_msix_unavail;
      if (block_start) begin
        block_q <= 1'b1;
      end else if (!unavail_q) begin
        block_q <= 1'b0;
      end
    end
  end

  assign mark_purge = (purge_q & purge_fence_q) |
      ({NUM_PORTS{block_start || block_q}} & ~OWN_PORT);

  always_comb begin
    for (int slot = 0; slot < MSIX_SLOTS; slot++) begin
      slot_hit[slot] = slot_valid_q[slot] && purge_hit(
          mark_purge, slot_mem[slot].stamp, egr_msix_retired_seq, ing_msix_posted_enq_seq
      );
    end
    built_hit = purge_hit(mark_purge, built.stamp, egr_msix_retired_seq, ing_msix_posted_enq_seq);
  end

  // head leaves or drops
  assign head_valid = slot_valid_q[rd_ptr_q];
  assign head_mark = slot_mark_q[rd_ptr_q];
  assign msix_egr_tlp = slot_mem[rd_ptr_q];
  assign drop = head_valid && (fenced_q || head_mark);
  assign queue_pop = egr_msix_pop || drop;
  assign msix_egr_valid = head_valid && !fenced_q && !head_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q <= '0;
      purge_fence_q <= '0;
      slot_valid_q <= '0;
      slot_mark_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      purge_q <= ctn_msix_purge;
      purge_fence_q <= ctn_msix_purge_fence;
      slot_mark_q <= slot_mark_q | slot_hit;
      if (queue_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        slot_valid_q[rd_ptr_q] <= 1'b0;
      end
      if (req_valid_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        slot_valid_q[wr_ptr_q] <= 1'b1;
        slot_mark_q[wr_ptr_q] <= built_hit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_q) begin
      slot_mem[wr_ptr_q] <= built;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= queue_pop;
    end
  end

  assign msix_regs_credit = credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_regs_write_drop <= 1'b0;
    end else begin
      msix_regs_write_drop <= drop;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^ctl_msix_port_cfg;

endmodule

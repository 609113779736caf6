module kntb_tracker_formal
  import kntb_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned RESERVED = 1,
    parameter int unsigned DESCS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMEOUT_W-1:0] timeout_cycles,
    input logic egr_trk_alloc_valid,
    input kntb_trk_entry_t egr_trk_alloc_entry,
    input logic ing_trk_lookup_valid,
    input kntb_tlp_hdr_t ing_trk_lookup_hdr,
    input logic ing_trk_op_credit,
    input logic ing_trk_held_valid,
    input logic ing_trk_held_dropped,
    input logic [TLP_CELL_CNT_W-1:0] ing_trk_held_cells,
    input logic [TRK_W-1:0] ing_trk_held_entry,
    input kntb_desc_idx_t ing_trk_held_desc,
    input logic ing_trk_lookup_idle,
    input logic [NUM_PORTS-1:0] synth_back,
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned DESC_W = $clog2(DESCS);

  kntb_cfg_t regs_trk_cfg;
  logic [NUM_PORTS-1:0] trk_egr_avail;
  kntb_trk_tag_t trk_egr_free_tag;
  logic trk_egr_cancel_valid;
  kntb_port_t trk_egr_cancel_source;
  logic [TRK_W-1:0] trk_egr_cancel_index;
  logic trk_ing_lookup_ready;
  logic trk_ing_result_valid;
  kntb_trk_result_t trk_ing_result;
  kntb_err_event_t trk_regs_err;
  logic [NUM_PORTS-1:0] trk_ctn_purge_done;
  logic trk_cbuf_split_return_valid;
  logic [CELL_CNT_W-1:0] trk_cbuf_split_return_cells;
  logic trk_regs_unanswered;

  always_comb begin
    regs_trk_cfg = '0;
    regs_trk_cfg.port[1].timeout_cycles = timeout_cycles;
  end

  kntb_tracker #(
      .PORT     (1),
      .ENTRIES  (ENTRIES),
      .RESERVED (RESERVED),
      .DESCS    (DESCS),
      .AGE_LIMIT(2'd1)
  ) u_tracker (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_trk_cfg               (regs_trk_cfg),
      .trk_egr_avail              (trk_egr_avail),
      .trk_egr_free_tag           (trk_egr_free_tag),
      .egr_trk_alloc_valid        (egr_trk_alloc_valid),
      .egr_trk_alloc_entry        (egr_trk_alloc_entry),
      .trk_egr_cancel_valid       (trk_egr_cancel_valid),
      .trk_egr_cancel_source      (trk_egr_cancel_source),
      .trk_egr_cancel_index       (trk_egr_cancel_index),
      .ing_trk_lookup_valid       (ing_trk_lookup_valid),
      .trk_ing_lookup_ready       (trk_ing_lookup_ready),
      .ing_trk_lookup_hdr         (ing_trk_lookup_hdr),
      .trk_ing_result_valid       (trk_ing_result_valid),
      .trk_ing_result             (trk_ing_result),
      .ing_trk_op_credit          (ing_trk_op_credit),
      .ing_trk_held_valid         (ing_trk_held_valid),
      .ing_trk_held_dropped       (ing_trk_held_dropped),
      .ing_trk_held_cells         (ing_trk_held_cells),
      .ing_trk_held_entry         (ing_trk_held_entry),
      .ing_trk_held_desc          (ing_trk_held_desc),
      .ing_trk_lookup_idle        (ing_trk_lookup_idle),
      .ing_trk_synth_skip         (synth_back),
      .cbuf_trk_synth_release     ('0),
      .cbuf_trk_synth_dest        ('0),
      .cbuf_trk_synth_discard     ('0),
      .ctn_purge                  (ctn_purge),
      .ctn_purge_fence            (ctn_purge_fence),
      .trk_ctn_purge_done         (trk_ctn_purge_done),
      .trk_cbuf_split_return_valid(trk_cbuf_split_return_valid),
      .trk_cbuf_split_return_cells(trk_cbuf_split_return_cells),
      .trk_regs_err               (trk_regs_err),
      .trk_regs_unanswered        (trk_regs_unanswered)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  logic [TIMEOUT_W-1:0] timeout_before_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    timeout_before_q <= timeout_cycles;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // the egress: one read at a time per source, sub-requests of it until its last
  logic [NUM_PORTS-1:0] open_q;
  logic [NUM_PORTS-1:0] purging_q;
  logic [NUM_PORTS-1:0][1:0] purge_owed_q;
  logic [NUM_PORTS-1:0] block_open_q;
  logic [2:0] ops_owed_q;
  logic [NUM_PORTS-1:0][4:0] synth_owed_q;
  logic [ENTRIES-1:0][2:0] holds_owed_q;
  logic [DESCS-1:0] desc_parked_q;
  logic park_result;
  logic hold_result;
  logic [INDEX_W-1:0] hold_entry;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      purging_q[port] = purge_owed_q[port] != '0;
    end
  end

  assign hold_result = trk_ing_result_valid && trk_ing_result.action == TRK_DO_HOLD;
  assign hold_entry  = trk_ing_result.entry[INDEX_W-1:0];
  assign park_result = trk_ing_result_valid &&
      trk_ing_result.action inside {TRK_DO_LINK, TRK_DO_FREE};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      purge_owed_q <= '0;
      block_open_q <= '0;
      ops_owed_q <= '0;
      synth_owed_q <= '0;
      holds_owed_q <= '0;
      desc_parked_q <= '0;
    end else begin
      if (egr_trk_alloc_valid) begin
        open_q[egr_trk_alloc_entry.source] <= !egr_trk_alloc_entry.chain_last;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        purge_owed_q[port] <= purge_owed_q[port] + 2'(ctn_purge[port]) -
            2'(trk_ctn_purge_done[port]);
        if (ctn_purge[port]) begin
          block_open_q[port] <= !ctn_purge_fence[port];
        end
      end
      ops_owed_q <= ops_owed_q + 3'(trk_ing_result_valid && !trk_ing_result.lookup) -
          3'(ing_trk_op_credit);
      for (int port = 0; port < NUM_PORTS; port++) begin
        synth_owed_q[port] <= synth_owed_q[port] + 5'(trk_ing_result_valid &&
            trk_ing_result.action == TRK_DO_SYNTH && trk_ing_result.source == kntb_port_t'(port)) -
            5'(synth_back[port]);
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        holds_owed_q[entry] <= holds_owed_q[entry] +
            3'(hold_result && hold_entry == INDEX_W'(entry)) -
            3'(ing_trk_held_valid && ing_trk_held_entry[INDEX_W-1:0] == INDEX_W'(entry));
      end
      if (park_result) begin
        desc_parked_q[trk_ing_result.desc_idx[DESC_W-1:0]] <= 1'b0;
      end
      if (ing_trk_held_valid && !ing_trk_held_dropped) begin
        desc_parked_q[ing_trk_held_desc[DESC_W-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && egr_trk_alloc_valid) begin
      assume (trk_egr_avail[egr_trk_alloc_entry.source]);
      assume (egr_trk_alloc_entry.chain_first == !open_q[egr_trk_alloc_entry.source]);
      assume (egr_trk_alloc_entry.sub_bytes != '0);
    end
    // the ingress returns a credit per operation and reports each hold once, after it
    if (rst_n && ing_trk_op_credit) begin
      assume (ops_owed_q != '0);
    end
    // the buffer gives back a built completion only after it was emitted, whenever its
    // requester takes it
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rst_n && synth_back[port]) begin
        assume (synth_owed_q[port] != '0);
      end
    end
    if (rst_n && ing_trk_held_valid) begin
      assume (ing_trk_held_entry[TRK_W-1:INDEX_W] == '0);
      assume (holds_owed_q[ing_trk_held_entry[INDEX_W-1:0]] != '0);
      assume (ing_trk_held_desc < kntb_desc_idx_t'(DESCS));
    end
    // the buffer hands out a descriptor again only after the tracker has linked or freed it
    if (rst_n && ing_trk_held_valid && !ing_trk_held_dropped) begin
      assume (!desc_parked_q[ing_trk_held_desc[DESC_W-1:0]]);
    end
    // a short timeout that management does not change, so that ticks come every one to three cycles
    assume (timeout_cycles >= TIMEOUT_W'(4) && timeout_cycles < TIMEOUT_W'(16));
    if (started_q) begin
      assume (timeout_cycles == timeout_before_q);
    end
    // a port is purged again only after its purge is done, or fenced while its block is
    // open, and any others may be open
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ctn_purge[port] && purging_q[port]) begin
        assume (purge_owed_q[port] == 2'd1 && block_open_q[port] && ctn_purge_fence[port]);
      end
    end
    assume (ing_trk_lookup_hdr.tag[TRK_W-1:INDEX_W] == '0);
  end

  // reached by the cover task, the error event of a timeout a cycle after its completion
  logic synth_result_q;

  always_ff @(posedge clk) begin
    synth_result_q <= rst_n && trk_ing_result_valid && trk_ing_result.action == TRK_DO_SYNTH;
  end

  always_comb begin
    if (rst_n) begin
      cover (trk_ing_result_valid && trk_ing_result.action == TRK_DO_LINK);
      cover (synth_result_q && trk_regs_err.valid);
      cover (trk_ctn_purge_done != '0);
      cover ((purging_q & (purging_q - 1'b1)) != '0 && trk_ctn_purge_done != '0);
      cover (trk_egr_cancel_valid);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{trk_egr_cancel_valid, trk_egr_cancel_source, trk_egr_cancel_index,
                            trk_ing_lookup_ready, trk_regs_err, trk_ing_result,
                            trk_cbuf_split_return_valid, trk_cbuf_split_return_cells,
                            trk_ctn_purge_done, trk_regs_unanswered};

endmodule

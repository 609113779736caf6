module kntb_reseg_issue
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input kntb_port_cfg_t ctl_issue_port_cfg,

  // winning head
  input logic sched_issue_valid,
  input kntb_port_t sched_issue_source,
  input kntb_class_e sched_issue_class,
  input logic sched_issue_internal,
  input kntb_desc_t head_issue_desc,
  input kntb_desc_idx_t head_issue_idx,
  input kntb_reseg_piece_t head_issue_piece,
  input kntb_internal_tlp_t local_issue_tlp,
  input kntb_trk_tag_t trk_issue_tag,
  output logic issue_sched_ready,

  // transmit side
  output logic issue_xmit_valid,
  output kntb_piece_t issue_xmit_piece,
  input logic xmit_issue_ready,

  // partial frees between the issue and the buffer, per source
  input logic [NUM_PORTS-1:0] xmit_issue_part_done,
  output logic [NUM_PORTS-1:0] issue_reseg_part_busy
);

  localparam int unsigned ISSUE_DEPTH = 2;
  localparam int unsigned ISSUE_CNT_W = 2;
  localparam int unsigned PART_CNT_W = 6;

  kntb_piece_t piece_d;
  kntb_piece_t piece_q;
  kntb_piece_t skid_q;
  logic [ISSUE_DEPTH-1:0] valid_q;
  logic [ISSUE_DEPTH-1:0] valid_d;
  logic [ISSUE_CNT_W-1:0] count_q;
  logic [ISSUE_CNT_W-1:0] count_d;
  logic ready_q;
  logic load;
  logic xmit_pop;
  logic out_load;
  logic out_from_skid;
  logic skid_load;

  always_comb begin
    piece_d = '0;
    piece_d.source = sched_issue_source;
    piece_d.internal = sched_issue_internal;
    piece_d.tlp_class = sched_issue_class;
    piece_d.desc_idx = head_issue_idx;

    if (sched_issue_internal) begin
      piece_d.hdr = local_issue_tlp.hdr;
      if (tlp_class(local_issue_tlp.hdr.tlp_type) == CLS_CPL) begin
        piece_d.hdr.completer_id = ctl_issue_port_cfg.bdf;
      end else begin
        piece_d.hdr.requester_id = ctl_issue_port_cfg.bdf;
      end
      piece_d.inline_data = local_issue_tlp.data;
      piece_d.desc_idx = '0;
      piece_d.last_piece = 1'b1;
    end else begin
      piece_d.hdr.tlp_type = head_issue_desc.tlp_type;
      piece_d.hdr.addr = {head_issue_piece.addr, 2'b00};
      piece_d.hdr.length = LEN_W'(head_issue_piece.dws);
      piece_d.hdr.first_be = head_issue_piece.first_be;
      piece_d.hdr.last_be = head_issue_piece.last_be;
      piece_d.hdr.attr = head_issue_desc.attr;
      piece_d.hdr.tc = head_issue_desc.tc;
      piece_d.hdr.poisoned = head_issue_desc.poisoned;
      piece_d.cells = head_issue_piece.cells;
      piece_d.num_cells = head_issue_piece.num_cells;
      piece_d.last_piece = head_issue_piece.last && !head_issue_piece.desc_keep;

      case (sched_issue_class)
        CLS_NP: begin
          piece_d.hdr.requester_id = ctl_issue_port_cfg.bdf;
          piece_d.hdr.tag = ctl_issue_port_cfg.tag10_enable ? trk_issue_tag :
              TAG_W'(trk_issue_tag.index);
        end
        CLS_CPL: begin
          piece_d.hdr.requester_id = head_issue_desc.requester_id;
          piece_d.hdr.tag = head_issue_desc.tag;
          piece_d.hdr.completer_id = ctl_issue_port_cfg.bdf;
          piece_d.hdr.cpl_status = head_issue_desc.cpl_status;
          piece_d.hdr.byte_count = head_issue_piece.byte_count;
          piece_d.hdr.lower_addr = head_issue_piece.lower_addr;
          piece_d.first_dw = head_issue_piece.first_dw;
          piece_d.join_cells = head_issue_piece.join_cells;
          piece_d.join_dws = head_issue_piece.join_dws;
          piece_d.join_desc_idx = head_issue_piece.join_desc_idx;
          // a joined piece that leaves no tail frees the tail descriptor without cells, because
          // the partial free has already taken them
          piece_d.join_free = head_issue_piece.join_free;
          piece_d.join_free_cells = head_issue_piece.join_free &&
              (head_issue_piece.desc_keep || head_issue_piece.join_cells == '0);
          piece_d.keep_cells = head_issue_piece.desc_keep ? head_issue_piece.num_cells : '0;
          piece_d.lead_cells = (head_issue_piece.desc_keep && head_issue_piece.last) ?
              head_issue_piece.lead_cells : '0;
          piece_d.hdr.poisoned = head_issue_desc.poisoned || head_issue_piece.join_poisoned;
        end
        default: begin
          piece_d.hdr.requester_id = ctl_issue_port_cfg.bdf;
        end
      endcase
    end
  end

  logic unused_fields;
  assign unused_fields = ^{ctl_issue_port_cfg, head_issue_desc, head_issue_piece, local_issue_tlp};

  // two-entry skid, so the ready toward the scheduler is a flop
  assign xmit_pop = valid_q[0] && xmit_issue_ready;
  assign load = sched_issue_valid && issue_sched_ready;
  assign count_d = count_q + ISSUE_CNT_W'(load) - ISSUE_CNT_W'(xmit_pop);

  always_comb begin
    valid_d = valid_q;
    out_load = 1'b0;
    out_from_skid = 1'b0;
    skid_load = 1'b0;
    if (xmit_pop) begin
      if (valid_q[1]) begin
        out_load = 1'b1;
        out_from_skid = 1'b1;
        valid_d[1] = load;
        skid_load = load;
      end else begin
        out_load   = load;
        valid_d[0] = load;
      end
    end else if (load) begin
      if (valid_q[0]) begin
        skid_load  = 1'b1;
        valid_d[1] = 1'b1;
      end else begin
        out_load   = 1'b1;
        valid_d[0] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      count_q <= count_d;
      ready_q <= count_d < ISSUE_CNT_W'(ISSUE_DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      piece_q <= out_from_skid ? skid_q : piece_d;
    end
    if (skid_load) begin
      skid_q <= piece_d;
    end
  end

  // partial frees owed to the buffer
  logic [NUM_PORTS-1:0] part_issue_q;
  logic [NUM_PORTS-1:0][PART_CNT_W-1:0] part_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_issue_q <= '0;
      part_count_q <= '0;
      issue_reseg_part_busy <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        logic [PART_CNT_W-1:0] count;
        part_issue_q[source] <= load && (piece_d.lead_cells != '0) &&
            (piece_d.source == kntb_port_t'(source));
        count = part_count_q[source] + PART_CNT_W'(part_issue_q[source]) -
            PART_CNT_W'(xmit_issue_part_done[source]);
        part_count_q[source] <= count;
        issue_reseg_part_busy[source] <= count != '0;
      end
    end
  end

  assign issue_sched_ready = ready_q;
  assign issue_xmit_valid  = valid_q[0];
  assign issue_xmit_piece  = piece_q;

endmodule

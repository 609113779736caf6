module kntb_egress_stop
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic ctn_stop_fenced,
  input logic ctl_stop_restart,

  // pieces entering and leaving the issue stage, with their discard flag
  input logic issue_stop_load,
  input logic issue_stop_discard,
  input logic issue_stop_read,
  input logic issue_stop_msix,
  input logic issue_stop_take,
  input kntb_port_t issue_stop_source,
  input logic [STATS_BYTES_W-1:0] issue_stop_bytes,

  // beats of the data side
  input logic xmit_tx_valid,
  input kntb_beat_t xmit_tx_data,
  input logic [NUM_SLOTS-1:0] xmit_tx_sop,
  input kntb_tlp_hdr_t [NUM_SLOTS-1:0] xmit_tx_hdr,
  output logic xmit_tx_ready,

  output logic ntb_ctl_tx_valid,
  output kntb_beat_t ntb_ctl_tx_data,
  output logic [NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  output kntb_tlp_hdr_t [NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
  input logic ctl_ntb_tx_ready,

  // register-read completions and interrupt writes removed from a beat
  output logic [NUM_SLOTS-1:0] stop_regs_read_drop,
  output logic [NUM_SLOTS-1:0] stop_regs_msix_drop,

  // credits of granted tlps removed from a beat
  output kntb_credit_refund_t [NUM_CLASSES-1:0] stop_sched_refund,

  // every tlp the controller took, in grant order
  output logic stop_stats_valid,
  output kntb_port_t stop_stats_source,
  output logic [STATS_BYTES_W-1:0] stop_stats_bytes
);

  // The ring covers the issue stage, the piece queue of the data side, the
  // pieces its packer holds and the starts waiting for their statistics.
  localparam int unsigned DISCARD_DEPTH = 32;
  localparam int unsigned DISCARD_PTR_W = $clog2(DISCARD_DEPTH);

  logic [DISCARD_DEPTH-1:0] discard_q;
  logic [DISCARD_DEPTH-1:0] read_q;
  logic [DISCARD_DEPTH-1:0] msix_q;
  logic [DISCARD_DEPTH-1:0] charged_q;
  kntb_port_t [DISCARD_DEPTH-1:0] source_q;
  logic [DISCARD_DEPTH-1:0][STATS_BYTES_W-1:0] bytes_q;
  logic [DISCARD_DEPTH-1:0] settled_q;
  logic [DISCARD_DEPTH-1:0] sent_q;
  logic [DISCARD_PTR_W-1:0] report_ptr_q;
  logic [NUM_SLOTS-1:0][DISCARD_PTR_W-1:0] slot_entry;
  logic [NUM_SLOTS-1:0][DISCARD_PTR_W-1:0] tx_entry_q;
  logic tx_taken;
  logic [DISCARD_PTR_W-1:0] load_ptr_q;
  logic [DISCARD_PTR_W-1:0] take_ptr_q;
  logic [DISCARD_PTR_W-1:0] sent_ptr_q;
  logic [DISCARD_PTR_W-1:0] sent_ptr_next;
  logic [LEN_W:0] open_halves_q;
  logic open_stopped_q;
  logic [LEN_W:0] open_halves_next;
  logic open_stopped_next;
  logic [NUM_SLOTS-1:0] slot_keep;
  logic [NUM_SLOTS-1:0] slot_read;
  logic [NUM_SLOTS-1:0] slot_msix;
  logic [NUM_SLOTS-1:0] slot_refund;
  kntb_credit_refund_t [NUM_CLASSES-1:0] refund;

  // discard flag of every piece in grant order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ptr_q <= '0;
      take_ptr_q <= '0;
      discard_q <= '0;
      read_q <= '0;
      msix_q <= '0;
      charged_q <= '0;
    end else begin
      if (ctl_stop_restart) begin
        charged_q <= '0;
      end
      if (issue_stop_load) begin
        load_ptr_q <= load_ptr_q + 1'b1;
        discard_q[load_ptr_q] <= issue_stop_discard;
        read_q[load_ptr_q] <= issue_stop_read;
        msix_q[load_ptr_q] <= issue_stop_msix;
        charged_q[load_ptr_q] <= !ctl_stop_restart;
      end
      if (issue_stop_take) begin
        take_ptr_q <= take_ptr_q + 1'b1;
      end
    end
  end

  // transmit stop
  // Pieces granted before the fence can wait in the data side for their
  // cells for tens of cycles. Every TLP that starts in a beat loaded while
  // the port is fenced is therefore removed from the beat here, and so is
  // every discarded piece. A beat left empty is taken from the data side
  // without being sent. The TLP in progress is finished. The decision is
  // taken when a beat enters the transmit register, so a beat that is
  // waiting for ready is never changed.
  function automatic logic [LEN_W:0] tlp_halves(input kntb_tlp_type_e tlp_type,
                                                input logic [LEN_W-1:0] length);
    if (!tlp_has_data(tlp_type)) begin
      return (LEN_W + 1)'(1);
    end
    return (length_dws(length) + (LEN_W + 1)'(7)) >> 3;
  endfunction

  always_comb begin
    logic [LEN_W:0] halves;
    logic stopped;
    logic [DISCARD_PTR_W-1:0] pointer;
    halves = open_halves_q;
    stopped = open_stopped_q;
    pointer = sent_ptr_q;
    slot_keep = '0;
    slot_read = '0;
    slot_msix = '0;
    slot_refund = '0;
    slot_entry = '0;

    // lower half, then upper half
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (halves != '0) begin
        slot_keep[slot] = !stopped;
        halves = halves - 1'b1;
      end else if (xmit_tx_sop[slot]) begin
        stopped = ctn_stop_fenced || discard_q[pointer];
        slot_refund[slot] = ctn_stop_fenced && !discard_q[pointer] && charged_q[pointer];
        slot_read[slot] = read_q[pointer];
        slot_msix[slot] = msix_q[pointer];
        slot_entry[slot] = pointer;
        pointer = pointer + 1'b1;
        slot_keep[slot] = !stopped;
        halves = tlp_halves(xmit_tx_hdr[slot].tlp_type, xmit_tx_hdr[slot].length) - 1'b1;
      end
    end

    open_halves_next = halves;
    open_stopped_next = stopped;
    sent_ptr_next = pointer;
  end

  // credit refund
  // A tlp removed for the stop had its credits taken at its grant and never reaches the
  // controller, which keeps counting them as held by the bridge across the event. They are given
  // back to the scheduler, or every containment would lose them for good. Discarded pieces were
  // granted without credits and give nothing back. A link reset restarts the flow control and
  // clears the scheduler's credits, so a piece granted before it gives nothing back either, and no
  // refund leaves in a cycle that clears them.
  always_comb begin
    refund = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_refund[slot]) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (tlp_class(xmit_tx_hdr[slot].tlp_type) == kntb_class_e'(cls)) begin
            refund[cls].hdr = refund[cls].hdr + 2'd1;
            if (tlp_has_data(xmit_tx_hdr[slot].tlp_type)) begin
              refund[cls].data = refund[cls].data +
                  REFUND_DATA_W'(data_credits(xmit_tx_hdr[slot].length));
            end
          end
        end
      end
    end
  end

  // transmit register
  // The kept beat is registered before the port, so that the stop decision and the select of
  // the kept halves stay off the port. A beat left empty is still taken while the register waits.
  // The valid that drives the port has a kept copy for the ready, so that the port load stays
  // off the data side's ready. Synthesis would otherwise join the two equal registers.
  logic tx_load;
  logic tx_register_ready;
  (* keep *) logic tx_valid_q;

  assign tx_register_ready = !tx_valid_q || ctl_ntb_tx_ready;
  assign xmit_tx_ready = tx_register_ready || (slot_keep == '0);
  assign tx_load = xmit_tx_valid && tx_register_ready && (slot_keep != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ntb_ctl_tx_valid <= 1'b0;
      tx_valid_q <= 1'b0;
      ntb_ctl_tx_sop <= '0;
      tx_entry_q <= '0;
    end else begin
      if (tx_register_ready) begin
        ntb_ctl_tx_valid <= tx_load;
        tx_valid_q <= tx_load;
      end
      if (tx_load) begin
        ntb_ctl_tx_sop <= xmit_tx_sop & slot_keep;
        tx_entry_q <= slot_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_load) begin
      ntb_ctl_tx_data <= {
        slot_keep[1] ? xmit_tx_data[DATA_W-1:DATA_W/2] : (DATA_W / 2)'(0),
        slot_keep[0] ? xmit_tx_data[DATA_W/2-1:0] : (DATA_W / 2)'(0)
      };
      ntb_ctl_tx_hdr[0] <= slot_keep[0] ? xmit_tx_hdr[0] : '0;
      ntb_ctl_tx_hdr[1] <= slot_keep[1] ? xmit_tx_hdr[1] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_halves_q <= '0;
      open_stopped_q <= 1'b0;
      sent_ptr_q <= '0;
      stop_regs_read_drop <= '0;
      stop_regs_msix_drop <= '0;
      stop_sched_refund <= '0;
    end else begin
      stop_sched_refund <= (xmit_tx_valid && xmit_tx_ready && !ctl_stop_restart) ? refund : '0;
      stop_regs_read_drop <= (xmit_tx_valid && xmit_tx_ready) ? slot_read & xmit_tx_sop & ~slot_keep : '0;
      stop_regs_msix_drop <= (xmit_tx_valid && xmit_tx_ready) ? slot_msix & xmit_tx_sop & ~slot_keep : '0;
      if (xmit_tx_valid && xmit_tx_ready) begin
        open_halves_q <= open_halves_next;
        open_stopped_q <= open_stopped_next;
        sent_ptr_q <= sent_ptr_next;
      end
    end
  end

  // statistics
  // A tlp is counted once the controller has taken its first beat, so a tlp that the stop removes
  // is never counted. Two tlps can start in one beat, and the statistics take one a cycle, so
  // every entry is settled when its start is removed or taken and reported from the ring in
  // order. The entry is not loaded again before it is reported, which the checker asserts.
  always_ff @(posedge clk) begin
    if (issue_stop_take) begin
      source_q[take_ptr_q] <= issue_stop_source;
      bytes_q[take_ptr_q] <= issue_stop_bytes;
    end
  end

  assign tx_taken = ntb_ctl_tx_valid && ctl_ntb_tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
      sent_q <= '0;
      report_ptr_q <= '0;
      stop_stats_valid <= 1'b0;
      stop_stats_source <= '0;
      stop_stats_bytes <= '0;
    end else begin
      stop_stats_valid <= 1'b0;
      if (settled_q[report_ptr_q]) begin
        settled_q[report_ptr_q] <= 1'b0;
        report_ptr_q <= report_ptr_q + 1'b1;
        stop_stats_valid <= sent_q[report_ptr_q];
        stop_stats_source <= source_q[report_ptr_q];
        stop_stats_bytes <= bytes_q[report_ptr_q];
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (xmit_tx_valid && xmit_tx_ready && xmit_tx_sop[slot] && !slot_keep[slot]) begin
          settled_q[slot_entry[slot]] <= 1'b1;
          sent_q[slot_entry[slot]] <= 1'b0;
        end
        if (tx_taken && ntb_ctl_tx_sop[slot]) begin
          settled_q[tx_entry_q[slot]] <= 1'b1;
          sent_q[tx_entry_q[slot]] <= 1'b1;
        end
      end
    end
  end

endmodule

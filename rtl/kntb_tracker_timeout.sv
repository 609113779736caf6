module kntb_tracker_timeout
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [TIMEOUT_W-1:0] regs_timeout_cycles,
    output logic tick,

    // read that times out in this cycle
    input logic timeout_event,
    input logic [BC_W-1:0] timeout_bytes,
    input logic [LA_W-1:0] timeout_lower_addr,
    input kntb_trk_static_t ram_static,
    input logic crossed,
    input logic rcb_128,

    output kntb_err_event_t trk_regs_err
);

  // timeout tick, a quarter of the programmed timeout
  logic [TRK_TICK_W-1:0] tick_period_q;
  logic [TRK_TICK_W-1:0] tick_count_q;

  assign tick = tick_count_q >= tick_period_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_period_q <= '1;
      tick_count_q  <= '0;
    end else begin
      tick_period_q <= regs_timeout_cycles[TIMEOUT_W-1:2] - 1'b1;
      tick_count_q  <= tick ? '0 : tick_count_q + 1'b1;
    end
  end

  // timeout error event with the header of the read
  // The byte count and lower address of the log take a cycle of their own, because the bytes
  // not yet queued already come from two adds behind the static RAM.
  logic log_valid_q;
  logic [BC_W-1:0] log_not_queued_q;
  logic [LA_W-1:0] log_queued_end_q;
  logic [LA_W-1:0] log_start_q;
  logic log_crossed_q;
  logic log_rcb_128_q;
  logic err_valid_q;
  kntb_tlp_hdr_t err_hdr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      log_valid_q <= timeout_event;
      err_valid_q <= log_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (timeout_event) begin
      err_hdr_q <= '0;
      err_hdr_q.tlp_type <= TLP_MRD;
      err_hdr_q.requester_id <= ram_static.requester_id;
      err_hdr_q.tag <= ram_static.tag;
      err_hdr_q.attr <= ram_static.attr;
      err_hdr_q.tc <= ram_static.tc;
      log_not_queued_q <= timeout_bytes;
      log_queued_end_q <= timeout_lower_addr;
      log_start_q <= ram_static.start_lower_addr;
      log_crossed_q <= crossed;
      log_rcb_128_q <= rcb_128;
    end
    if (log_valid_q) begin
      {err_hdr_q.lower_addr, err_hdr_q.byte_count} <= trk_timeout_log(
          log_not_queued_q, log_queued_end_q, log_start_q, log_crossed_q, log_rcb_128_q);
    end
  end

  assign trk_regs_err = '{valid: err_valid_q, code: ERR_TIMEOUT, hdr: err_hdr_q};

  // the low bits of the timeout are below the tick, and only some static fields are logged
  logic unused_fields;
  assign unused_fields = ^{regs_timeout_cycles[1:0], ram_static};

endmodule

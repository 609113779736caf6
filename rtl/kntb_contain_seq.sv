module kntb_contain_seq
  import kntb_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 16,
    parameter int unsigned HOLD_CYCLES   = 65536
) (
    input logic clk,
    input logic rst_n,

    // port events and management, registered by the shared unit
    input logic event_link_down,
    input logic event_hot_reset,
    input logic event_flr,
    input logic stall,
    input logic release_request,
    input logic marks_held,
    input logic enq_busy,

    // purge arbiter
    output logic purge_request,
    input  logic purge_grant,
    input  logic purge_complete,

    output logic fenced,
    output logic blocked,
    output logic unavail,
    output kntb_ctn_status_t status,
    output logic contained_event,
    output logic flr_done,
    output logic stale_drop
);

  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES);
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES);

  typedef enum logic [2:0] {
    CTN_IDLE,
    CTN_SETTLE,
    CTN_REQUEST,
    CTN_PURGE,
    CTN_DONE
  } kntb_ctn_state_e;

  kntb_ctn_state_e state_q;
  kntb_ctn_state_e state_d;
  logic [SETTLE_W-1:0] settle_q;
  logic [SETTLE_W-1:0] settle_d;
  logic fenced_q;
  logic fenced_d;
  logic blocked_q;
  logic blocked_d;
  logic unavail_q;
  logic purge_done_q;
  logic purge_done_d;
  kntb_ctn_cause_t cause_q;
  kntb_ctn_cause_t cause_d;
  logic flr_pending_q;
  logic flr_pending_d;
  logic release_held_q;
  logic release_held_d;
  logic [HOLD_W-1:0] hold_q;
  logic [HOLD_W-1:0] hold_d;
  logic stale_drop_q;
  logic stale_drop_d;
  logic event_pulse_d;
  logic flr_done_d;

  logic any_event;
  logic escalate;
  kntb_ctn_cause_t event_cause;

  assign event_cause = '{
          link_down: event_link_down,
          hot_reset: event_hot_reset,
          flr: event_flr,
          stall: 1'b0
      };
  assign any_event = event_link_down || event_hot_reset || event_flr;

  // an event on a port that is only blocked turns the block into a fence
  assign escalate = any_event && !fenced_q;

  always_comb begin
    state_d = state_q;
    settle_d = settle_q;
    fenced_d = fenced_q;
    blocked_d = blocked_q;
    purge_done_d = purge_done_q;
    cause_d = cause_q;
    flr_pending_d = flr_pending_q;
    release_held_d = release_held_q;
    hold_d = '0;
    stale_drop_d = 1'b0;
    event_pulse_d = 1'b0;
    flr_done_d = 1'b0;

    if (state_q != CTN_IDLE) begin
      cause_d = cause_q | event_cause;
    end

    case (state_q)
      CTN_IDLE: begin
        if (any_event) begin
          state_d = CTN_SETTLE;
          settle_d = '0;
          fenced_d = 1'b1;
          cause_d = event_cause;
          flr_pending_d = event_flr;
        end else if (stall) begin
          state_d   = CTN_SETTLE;
          settle_d  = '0;
          blocked_d = 1'b1;
          cause_d   = '{link_down: 1'b0, hot_reset: 1'b0, flr: 1'b0, stall: 1'b1};
        end
      end

      CTN_SETTLE: begin
        flr_pending_d = flr_pending_q || event_flr;
        if (escalate) begin
          fenced_d  = 1'b1;
          blocked_d = 1'b0;
          settle_d  = '0;
        end else if (settle_q == SETTLE_W'(SETTLE_CYCLES - 1)) begin
          state_d = CTN_REQUEST;
        end else begin
          settle_d = settle_q + 1'b1;
        end
      end

      // An escalation takes a new settle time and a fence purge, which is granted
      // while the block purge may still be open, so its walks join those of the
      // block instead of waiting for its answers.
      CTN_REQUEST: begin
        flr_pending_d = flr_pending_q || event_flr;
        if (escalate) begin
          state_d   = CTN_SETTLE;
          settle_d  = '0;
          fenced_d  = 1'b1;
          blocked_d = 1'b0;
        end else if (purge_grant) begin
          state_d = CTN_PURGE;
        end
      end

      CTN_PURGE: begin
        flr_pending_d = flr_pending_q || event_flr;
        if (escalate) begin
          state_d   = CTN_SETTLE;
          settle_d  = '0;
          fenced_d  = 1'b1;
          blocked_d = 1'b0;
        end else if (purge_complete) begin
          state_d = CTN_DONE;
          purge_done_d = 1'b1;
          event_pulse_d = 1'b1;
          flr_done_d = flr_pending_d;
          flr_pending_d = 1'b0;
        end
      end

      // An event in the cycle of a release wins, and the release is ignored.
      // The release of a fence toggles the epoch of the port, so it is held
      // while an egress still keeps marks for the epoch it would start, and
      // while a TLP or tracker operation of the port is still on its way into
      // its buffer, because it would otherwise be stamped or queued after the
      // toggle. An event cancels a held release. A release held for HOLD_CYCLES has every
      // egress drop the completions of the older epoch, because a requester
      // with the stall score off could otherwise hold it for ever.
      CTN_DONE: begin
        if (escalate) begin
          state_d = CTN_SETTLE;
          settle_d = '0;
          fenced_d = 1'b1;
          blocked_d = 1'b0;
          purge_done_d = 1'b0;
          flr_pending_d = event_flr;
        end else if (any_event) begin
          flr_done_d = event_flr;
          release_held_d = 1'b0;
        end else if (release_request || release_held_q) begin
          if (fenced_q && (marks_held || enq_busy)) begin
            release_held_d = 1'b1;
            if (release_held_q) begin
              stale_drop_d = stale_drop_q || (hold_q == HOLD_W'(HOLD_CYCLES - 1));
              hold_d = stale_drop_d ? hold_q : hold_q + 1'b1;
            end
          end else begin
            state_d = CTN_IDLE;
            fenced_d = 1'b0;
            blocked_d = 1'b0;
            purge_done_d = 1'b0;
            cause_d = '0;
            release_held_d = 1'b0;
          end
        end
      end

      default: begin
        state_d = CTN_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CTN_IDLE;
      settle_q <= '0;
      fenced_q <= 1'b0;
      blocked_q <= 1'b0;
      unavail_q <= 1'b0;
      purge_done_q <= 1'b0;
      cause_q <= '0;
      flr_pending_q <= 1'b0;
      release_held_q <= 1'b0;
      hold_q <= '0;
      stale_drop_q <= 1'b0;
      contained_event <= 1'b0;
      flr_done <= 1'b0;
    end else begin
      state_q <= state_d;
      settle_q <= settle_d;
      fenced_q <= fenced_d;
      blocked_q <= blocked_d;
      unavail_q <= state_d != CTN_IDLE;
      purge_done_q <= purge_done_d;
      cause_q <= cause_d;
      flr_pending_q <= flr_pending_d;
      release_held_q <= release_held_d;
      hold_q <= hold_d;
      stale_drop_q <= stale_drop_d;
      contained_event <= event_pulse_d;
      flr_done <= flr_done_d;
    end
  end

  assign purge_request = state_q == CTN_REQUEST;
  assign fenced = fenced_q;
  assign blocked = blocked_q;
  assign unavail = unavail_q;
  assign stale_drop = stale_drop_q;
  assign status = '{
          fenced: fenced_q,
          blocked: blocked_q,
          purge_done: purge_done_q,
          release_held: release_held_q,
          cause: cause_q
      };

endmodule

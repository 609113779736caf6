module kntb_tracker_room
  import kntb_pkg::*;
  import kntb_tracker_pkg::*;
#(
    parameter int unsigned WAIT_CYCLES = TRK_ROOM_WAIT,
    parameter int unsigned HOLD_CYCLES = TRK_ROOM_HOLD,
    localparam int unsigned FREES = NUM_PORTS + 1
) (
    input logic clk,
    input logic rst_n,

    // built completions emitted by the engine
    input logic synth_emit,
    input kntb_port_t synth_source,

    // and given back by the buffer or skipped by the ingress
    input logic [FREES-1:0] cbuf_trk_synth_release,
    input kntb_port_t [FREES-1:0] cbuf_trk_synth_dest,
    input logic [NUM_PORTS-1:0] cbuf_trk_synth_discard,
    input logic [NUM_PORTS-1:0] ing_trk_synth_skip,

    output logic [TRK_SYNTH_W-1:0] used_q[NUM_PORTS],
    output logic [NUM_PORTS-1:0] room_q,
    output logic [NUM_PORTS-1:0] slow_q,
    output logic [NUM_PORTS-1:0] stuck_q
);

  localparam int unsigned SHARED = TRK_SYNTH_DESCS - (NUM_PORTS - 1) * TRK_SYNTH_OWN;
  localparam int unsigned BACK_W = $clog2(FREES + 3);
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES);

  if (SHARED == 0 || SHARED > TRK_SYNTH_DESCS) begin : g_share_check
    $error("kntb_tracker_room: shares of %0d leave no shared descriptor", TRK_SYNTH_OWN);
  end

  logic [TRK_SYNTH_W-1:0] used_next[NUM_PORTS];
  logic [TRK_SYNTH_W-1:0] shared_next;
  logic [BACK_W-1:0] back[NUM_PORTS];
  logic [HOLD_W-1:0] hold_q[NUM_PORTS];

  // descriptors in use per requester, and those beyond its own share
  always_comb begin
    shared_next = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      back[port] = BACK_W'(cbuf_trk_synth_discard[port]) + BACK_W'(ing_trk_synth_skip[port]);
      for (int source = 0; source < FREES; source++) begin
        back[port] = back[port] + BACK_W'(cbuf_trk_synth_release[source] &&
                                          cbuf_trk_synth_dest[source] == kntb_port_t'(port));
      end
      used_next[port] = used_q[port] + TRK_SYNTH_W'(synth_emit && synth_source == kntb_port_t'(port))
          - TRK_SYNTH_W'(back[port]);
      if (used_next[port] > TRK_SYNTH_W'(TRK_SYNTH_OWN)) begin
        shared_next = shared_next + used_next[port] - TRK_SYNTH_W'(TRK_SYNTH_OWN);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        used_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        used_q[port] <= used_next[port];
        room_q[port] <= used_next[port] < TRK_SYNTH_W'(TRK_SYNTH_OWN) ||
            shared_next < TRK_SYNTH_W'(SHARED);
      end
    end
  end

  // requesters that have had no room for the wait time, and for the hold time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slow_q  <= '0;
      stuck_q <= '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        hold_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (room_q[port]) begin
          hold_q[port]  <= '0;
          slow_q[port]  <= 1'b0;
          stuck_q[port] <= 1'b0;
        end else begin
          if (hold_q[port] == HOLD_W'(WAIT_CYCLES - 1)) begin
            slow_q[port] <= 1'b1;
          end
          if (hold_q[port] == HOLD_W'(HOLD_CYCLES - 1)) begin
            stuck_q[port] <= 1'b1;
          end else begin
            hold_q[port] <= hold_q[port] + 1'b1;
          end
        end
      end
    end
  end

endmodule

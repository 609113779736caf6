module kntb_contain_serial
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // concurrent purges
    input  logic [NUM_PORTS-1:0] ctn_purge,
    input  logic [NUM_PORTS-1:0] ctn_purge_fence,
    output logic [NUM_PORTS-1:0] purge_done,

    // unit that takes one purge at a time
    output logic [NUM_PORTS-1:0] unit_purge,
    output logic unit_purge_fence,
    input logic unit_purge_done
);

  logic [NUM_PORTS-1:0] pending_q;
  logic [NUM_PORTS-1:0] waiting;
  logic busy_q;
  kntb_port_t port_q;
  logic fence_q;
  logic issue;
  kntb_port_t issue_port;

  // Peers go before the own port, lowest first, so that a peer fenced in the same
  // cycle has dropped its reads before the purge of the own port answers the rest.
  // A purge is passed through in the cycle of its pulse when the unit is idle.
  assign waiting = pending_q | ctn_purge;

  always_comb begin
    issue_port = kntb_port_t'(PORT);
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (waiting[port] && port != PORT) begin
        issue_port = kntb_port_t'(port);
      end
    end
    issue = !busy_q && waiting != '0;
    unit_purge = issue ? NUM_PORTS'(1) << issue_port : '0;
    unit_purge_fence = issue ? ctn_purge_fence[issue_port] : fence_q;
    purge_done = unit_purge_done ? NUM_PORTS'(1) << port_q : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      busy_q <= 1'b0;
      port_q <= '0;
      fence_q <= 1'b0;
    end else begin
      pending_q <= waiting & ~unit_purge;
      if (issue) begin
        busy_q <= 1'b1;
        port_q <= issue_port;
        fence_q <= ctn_purge_fence[issue_port];
      end else if (unit_purge_done) begin
        busy_q <= 1'b0;
      end
    end
  end

endmodule

// the netlist is built with the default settle time and has no parameters
module kntb_contain
  import kntb_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 16,
    parameter int unsigned HOLD_CYCLES = 65536,
    parameter int unsigned QUIET_CYCLES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] ctl_ntb_link_up,
    input logic [NUM_PORTS-1:0] ctl_ntb_hot_reset,
    input logic [NUM_PORTS-1:0] ctl_ntb_flr,
    output logic [NUM_PORTS-1:0] ntb_ctl_flr_done,
    input logic [NUM_PORTS-1:0] egr_ctn_stall,
    input logic [NUM_PORTS-1:0] regs_ctn_release,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cbuf_ctn_purge_done,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ctn_purge_done,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_ctn_marks_held,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] trk_ctn_purge_done,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] local_ctn_purge_done,
    input logic [NUM_PORTS-1:0] ing_ctn_enq_busy,
    input logic [NUM_PORTS-1:0] cbuf_ctn_enq_busy,
    output logic [NUM_PORTS-1:0] ctn_fenced,
    output logic [NUM_PORTS-1:0] ctn_unavail,
    output logic [NUM_PORTS-1:0] ctn_blocked,
    output logic [NUM_PORTS-1:0] ctn_purge,
    output logic [NUM_PORTS-1:0] ctn_purge_fence,
    output logic [NUM_PORTS-1:0] ctn_stale_drop,
    output kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status,
    output logic [NUM_PORTS-1:0] ctn_regs_event
);

  if (SETTLE_CYCLES != 16 || HOLD_CYCLES != 65536 || QUIET_CYCLES != 8) begin : g_settle_check
    $error("the netlist is built for SETTLE_CYCLES 16, HOLD_CYCLES 65536 and QUIET_CYCLES 8");
  end

  kntb_contain_netlist u_netlist (.*);

endmodule

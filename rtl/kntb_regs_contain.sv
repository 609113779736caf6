module kntb_regs_contain
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // execute stage, one mapped write
  input logic engine_write,
  input kntb_reg_sel_t engine_sel,
  input logic [BE_W-1:0] engine_be,
  input logic [REG_DATA_W-1:0] engine_wdata,

  // containment unit and ingress drop counts
  input kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status,
  input logic [NUM_PORTS-1:0] ctn_regs_event,
  input kntb_ing_drops_t [NUM_PORTS-1:0] ing_regs_drops,
  output logic [NUM_PORTS-1:0] regs_ctn_release,

  // toward the read multiplexer and the interrupt status
  output kntb_ctn_status_t [NUM_PORTS-1:0] contain_read_status,
  output logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] contain_read_fence_drops,
  output logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] contain_read_block_drops,
  output logic [NUM_PORTS-1:0] contain_err_event
);

  localparam logic [DROP_COUNT_W-1:0] DROP_COUNT_MAX = '1;

  kntb_ctn_status_t [NUM_PORTS-1:0] status_q;
  logic [NUM_PORTS-1:0] event_q;
  kntb_ing_drops_t [NUM_PORTS-1:0] drops_q;
  logic [NUM_PORTS-1:0] release_q;
  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] fence_drops_q;
  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] block_drops_q;
  logic [NUM_PORTS-1:0] fence_clear_q;
  logic [NUM_PORTS-1:0] block_clear_q;

  // inputs from the containment unit and the slices enter a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      event_q  <= '0;
      drops_q  <= '0;
    end else begin
      status_q <= ctn_regs_status;
      event_q  <= ctn_regs_event;
      drops_q  <= ing_regs_drops;
    end
  end

  // a write of 1 to RELEASE leaves as a one-cycle pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= '0;
      if (engine_write && engine_sel.kind == REG_CONTAIN_RELEASE && engine_be[0]
          && engine_wdata[0]) begin
        release_q[engine_sel.port] <= 1'b1;
      end
    end
  end

  // clears are registered after the decode, so it stays out of the counter adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_clear_q <= '0;
      block_clear_q <= '0;
    end else begin
      fence_clear_q <= '0;
      block_clear_q <= '0;
      if (engine_write && engine_sel.kind == REG_FENCE_DROPS) begin
        fence_clear_q[engine_sel.port] <= 1'b1;
      end
      if (engine_write && engine_sel.kind == REG_BLOCK_DROPS) begin
        block_clear_q[engine_sel.port] <= 1'b1;
      end
    end
  end

  // drop counters saturate, and any write clears one
  always_ff @(posedge clk or negedge rst_n) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        fence_drops_q[port] <= '0;
        block_drops_q[port] <= '0;
      end else begin
        logic [DROP_COUNT_W:0] fence_sum;
        logic [DROP_COUNT_W:0] block_sum;
        logic fence_clear;
        logic block_clear;
        fence_clear = fence_clear_q[port];
        block_clear = block_clear_q[port];
        fence_sum = {1'b0, fence_clear ? '0 : fence_drops_q[port]}
            + (DROP_COUNT_W + 1)'(drops_q[port].fenced);
        block_sum = {1'b0, block_clear ? '0 : block_drops_q[port]}
            + (DROP_COUNT_W + 1)'(drops_q[port].blocked);
        fence_drops_q[port] <= fence_sum[DROP_COUNT_W] ? DROP_COUNT_MAX : fence_sum[DROP_COUNT_W-1:0];
        block_drops_q[port] <= block_sum[DROP_COUNT_W] ? DROP_COUNT_MAX : block_sum[DROP_COUNT_W-1:0];
      end
    end
  end

  assign regs_ctn_release = release_q;
  assign contain_read_status = status_q;
  assign contain_read_fence_drops = fence_drops_q;
  assign contain_read_block_drops = block_drops_q;
  assign contain_err_event = event_q;

  logic unused_sel;
  assign unused_sel = ^{engine_sel.index, engine_be[3:1], engine_wdata[31:1]};

endmodule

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

  // containment unit, ingress drop counts and stale completions dropped per egress and source
  input kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status,
  input logic [NUM_PORTS-1:0] ctn_regs_event,
  input kntb_ing_drops_t [NUM_PORTS-1:0] ing_regs_drops,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_regs_stale_drop,
  output logic [NUM_PORTS-1:0] regs_ctn_release,

  // toward the read multiplexer and the interrupt status
  output kntb_ctn_status_t [NUM_PORTS-1:0] contain_read_status,
  output logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] contain_read_fence_drops,
  output logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] contain_read_block_drops,
  output logic [NUM_PORTS-1:0] contain_err_event
);

  kntb_ctn_status_t [NUM_PORTS-1:0] status_q;
  logic [NUM_PORTS-1:0] event_q;
  kntb_ing_drops_t [NUM_PORTS-1:0] drops_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] stale_q;
  logic [NUM_PORTS-1:0][2:0] fence_step;
  logic [NUM_PORTS-1:0] release_q;
  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] fence_drops;
  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] block_drops;
  logic [NUM_PORTS-1:0] ingress_bar0_unused;

  // inputs from the containment unit and the slices enter a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      event_q  <= '0;
      drops_q  <= '0;
      stale_q  <= '0;
    end else begin
      status_q <= ctn_regs_status;
      event_q  <= ctn_regs_event;
      drops_q  <= ing_regs_drops;
      stale_q  <= egr_regs_stale_drop;
    end
  end

  // TLPs of host p dropped while p was contained: those of its ingress, and its
  // completions that the egresses dropped because its release was held too long
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      fence_step[port] = 3'(drops_q[port].fenced);
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        fence_step[port] = fence_step[port] + 3'(stale_q[egress][port]);
      end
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

  // drop counters saturate, and any write clears one
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_drops
    logic fence_clear;
    logic block_clear;

    assign fence_clear = engine_write && engine_sel.kind == REG_FENCE_DROPS
        && engine_sel.port == kntb_port_t'(port);
    assign block_clear = engine_write && engine_sel.kind == REG_BLOCK_DROPS
        && engine_sel.port == kntb_port_t'(port);

    kntb_regs_drop_counter #(
      .STEP_W(3)
    ) u_fence_drops (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_write(fence_clear),
      .step       (fence_step[port]),
      .count      (fence_drops[port])
    );

    kntb_regs_drop_counter u_block_drops (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_write(block_clear),
      .step       (drops_q[port].blocked),
      .count      (block_drops[port])
    );
  end

  assign regs_ctn_release = release_q;
  assign contain_read_status = status_q;
  assign contain_read_fence_drops = fence_drops;
  assign contain_read_block_drops = block_drops;
  assign contain_err_event = event_q;

  // fenced bar0 requests are counted by the status block
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      ingress_bar0_unused[port] = drops_q[port].bar0;
    end
  end

  logic unused_sel;
  assign unused_sel = ^{engine_sel.index, engine_be[3:1], engine_wdata[31:1], ingress_bar0_unused};

endmodule

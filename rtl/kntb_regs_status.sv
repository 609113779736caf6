module kntb_regs_status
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

  // status of the slices
  input logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] trk_regs_allocated,
  input logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] trk_regs_quarantined,
  input logic [NUM_PORTS-1:0] trk_regs_unanswered,
  input logic [NUM_PORTS-1:0] local_regs_read_drop,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] egr_regs_read_drop,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] egr_regs_msix_drop,
  input logic [NUM_PORTS-1:0] msix_regs_write_drop,
  input logic [NUM_PORTS-1:0] local_regs_bar0_drop,
  input logic [NUM_PORTS-1:0] cbuf_regs_bar0_drop,
  input logic [NUM_PORTS-1:0] ing_regs_bar0_drop,

  // bar0 accesses the engine dropped for a fence
  input logic [NUM_PORTS-1:0] engine_bar0_drop,

  // cell error injection
  output kntb_ecc_inject_t [NUM_PORTS-1:0] regs_cbuf_ecc_inject,
  input logic [NUM_PORTS-1:0] cbuf_regs_ecc_inject_done,

  // register words of every port block
  output logic [NUM_PORTS-1:0][STATUS_WORDS-1:0][REG_DATA_W-1:0] status_read_word
);

  logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] allocated_q;
  logic [NUM_PORTS-1:0][TRK_COUNT_W-1:0] quarantined_q;
  logic [NUM_PORTS-1:0] read_drop_q;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] stop_drop_q;
  logic [NUM_PORTS-1:0] write_drop_q;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] stop_write_drop_q;
  logic [NUM_PORTS-1:0] bar0_drop_q;
  logic [NUM_PORTS-1:0] walk_drop_q;
  logic [NUM_PORTS-1:0] ingress_drop_q;
  logic [NUM_PORTS-1:0] inject_done_q;
  logic [NUM_PORTS-1:0] unanswered_q;

  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] msix_drops;
  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] read_drops;
  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] bar0_drops;
  logic [NUM_PORTS-1:0][DROP_COUNT_W-1:0] unanswered;

  logic [NUM_PORTS-1:0] arm_q;
  logic [NUM_PORTS-1:0] two_q;
  logic [NUM_PORTS-1:0][ECC_BIT_W-1:0] bit_a_q;
  logic [NUM_PORTS-1:0][ECC_BIT_W-1:0] bit_b_q;
  kntb_ecc_inject_t [NUM_PORTS-1:0] inject_q;

  // slice signals enter a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      quarantined_q <= '0;
      read_drop_q <= '0;
      stop_drop_q <= '0;
      write_drop_q <= '0;
      stop_write_drop_q <= '0;
      bar0_drop_q <= '0;
      walk_drop_q <= '0;
      ingress_drop_q <= '0;
      inject_done_q <= '0;
      unanswered_q <= '0;
    end else begin
      allocated_q <= trk_regs_allocated;
      quarantined_q <= trk_regs_quarantined;
      read_drop_q <= local_regs_read_drop;
      stop_drop_q <= egr_regs_read_drop;
      write_drop_q <= msix_regs_write_drop;
      stop_write_drop_q <= egr_regs_msix_drop;
      bar0_drop_q <= local_regs_bar0_drop;
      walk_drop_q <= cbuf_regs_bar0_drop;
      ingress_drop_q <= ing_regs_bar0_drop;
      inject_done_q <= cbuf_regs_ecc_inject_done;
      unanswered_q <= trk_regs_unanswered;
    end
  end

  // drop counters
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_drops
    logic purge_clear;
    logic bar0_clear;
    logic unanswered_clear;

    assign purge_clear = engine_write && engine_sel.kind == REG_PURGE_DROPS
        && engine_sel.port == kntb_port_t'(port);
    assign bar0_clear = engine_write && engine_sel.kind == REG_BAR0_DROPS
        && engine_sel.port == kntb_port_t'(port);
    assign unanswered_clear = engine_write && engine_sel.kind == REG_TRK_UNANSWERED
        && engine_sel.port == kntb_port_t'(port);

    // interrupt writes dropped at the msi-x head, and those the egress removed at its transmit stop
    kntb_regs_drop_counter #(
      .STEP_W(2)
    ) u_msix_drops (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_write(purge_clear),
      .step       (2'(write_drop_q[port]) + 2'(stop_write_drop_q[port][0]) + 2'(stop_write_drop_q[port][1])),
      .count      (msix_drops[port])
    );

    // completions dropped in the local queue, and those the egress removed at its transmit stop
    kntb_regs_drop_counter #(
      .STEP_W(2)
    ) u_read_drops (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_write(purge_clear),
      .step       (2'(read_drop_q[port]) + 2'(stop_drop_q[port][0]) + 2'(stop_drop_q[port][1])),
      .count      (read_drops[port])
    );

    // the ingress, local queue, purge walk and engine each drop a different request
    kntb_regs_drop_counter #(
      .STEP_W(3)
    ) u_bar0_drops (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_write(bar0_clear),
      .step       (3'(ingress_drop_q[port]) + 3'(bar0_drop_q[port]) + 3'(walk_drop_q[port])
                   + 3'(engine_bar0_drop[port])),
      .count      (bar0_drops[port])
    );

    kntb_regs_drop_counter #(
      .STEP_W(1)
    ) u_unanswered (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_write(unanswered_clear),
      .step       (unanswered_q[port]),
      .count      (unanswered[port])
    );
  end

  // injection control, which ignores a write while armed so a done pulse answers the last arm
  logic [NUM_PORTS-1:0] inject_write;
  logic [NUM_PORTS-1:0][REG_DATA_W-1:0] inject_value;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      inject_write[port] = engine_write && engine_sel.kind == REG_ECC_INJECT
          && engine_sel.port == kntb_port_t'(port) && !arm_q[port];
      inject_value[port] = merge(
          {arm_q[port], two_q[port], 4'd0, bit_b_q[port], 6'd0, bit_a_q[port]}, engine_wdata, engine_be
      );
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_inject
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arm_q[port] <= 1'b0;
        two_q[port] <= 1'b0;
        bit_a_q[port] <= '0;
        bit_b_q[port] <= '0;
        inject_q[port] <= '0;
      end else begin
        inject_q[port].valid <= 1'b0;
        if (inject_write[port]) begin
          bit_a_q[port] <= inject_value[port][ECC_BIT_W-1:0];
          bit_b_q[port] <= inject_value[port][16+:ECC_BIT_W];
          two_q[port] <= inject_value[port][30];
          arm_q[port] <= inject_value[port][31];
          inject_q[port] <= '{
              valid: inject_value[port][31],
              two: inject_value[port][30],
              bit_b: inject_value[port][16+:ECC_BIT_W],
              bit_a: inject_value[port][ECC_BIT_W-1:0]
          };
        end else if (inject_done_q[port]) begin
          arm_q[port] <= 1'b0;
        end
      end
    end
  end

  assign regs_cbuf_ecc_inject = inject_q;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      status_read_word[port][0] = {
        7'd0, quarantined_q[port], 7'd0, allocated_q[port]
      };
      status_read_word[port][1] = {read_drops[port], msix_drops[port]};
      status_read_word[port][2] = 32'(bar0_drops[port]);
      status_read_word[port][3] = {
        arm_q[port], two_q[port], 4'd0, bit_b_q[port], 6'd0, bit_a_q[port]
      };
      status_read_word[port][4] = 32'(unanswered[port]);
    end
  end

  logic unused_bits;
  always_comb begin
    unused_bits = ^engine_sel.index;
    for (int port = 0; port < NUM_PORTS; port++) begin
      unused_bits = unused_bits ^ (^inject_value[port][29:26]) ^ (^inject_value[port][15:10]);
    end
  end

endmodule

module kntb_regs_msix
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input kntb_port_cfg_t [NUM_PORTS-1:0] ctl_regs_port_cfg,

  // execute stage, one mapped write of the msix page
  input logic engine_msix_write,
  input kntb_reg_sel_t engine_msix_sel,
  input logic [BE_W-1:0] engine_msix_be,
  input logic [REG_DATA_W-1:0] engine_msix_wdata,

  // second stage
  input kntb_reg_sel_t engine_msix_read_sel,
  output logic [REG_DATA_W-1:0] msix_engine_rdata,

  input kntb_raise_t doorbell_msix_raise,

  // interrupt writes
  output logic [NUM_PORTS-1:0] regs_msix_req_valid,
  output kntb_msix_req_t [NUM_PORTS-1:0] regs_msix_req,
  input logic [NUM_PORTS-1:0] msix_regs_credit
);

  localparam int unsigned SLOT_CNT_W = $clog2(MSIX_SLOTS + 1);

  typedef logic [MSIX_VECTORS-1:0] vectors_t;
  typedef logic [MSIX_VECTOR_W-1:0] vector_t;
  typedef logic [SLOT_CNT_W-1:0] slots_t;

  logic [NUM_PORTS-1:0][MSIX_VECTORS-1:0][ADDR_W-1:2] address_q;
  logic [NUM_PORTS-1:0][MSIX_VECTORS-1:0][REG_DATA_W-1:0] data_q;
  vectors_t [NUM_PORTS-1:0] mask_q;
  vectors_t [NUM_PORTS-1:0] pending_q;
  vectors_t [NUM_PORTS-1:0] pending_d;
  vectors_t [NUM_PORTS-1:0] after_q;
  vectors_t [NUM_PORTS-1:0] after_d;
  logic [NUM_PORTS-1:0] enable_q;
  logic [NUM_PORTS-1:0] function_mask_q;
  logic [NUM_PORTS-1:0] credit_q;
  slots_t [NUM_PORTS-1:0] slots_q;
  logic [NUM_PORTS-1:0] send;
  vector_t [NUM_PORTS-1:0] send_vector;
  logic [NUM_PORTS-1:0] req_valid_q;
  kntb_msix_req_t [NUM_PORTS-1:0] req_q;

  kntb_port_t port;
  vector_t vector;
  logic [1:0] word;
  logic table_write;

  // configuration header and credits enter through flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      function_mask_q <= '0;
      credit_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        enable_q[p] <= ctl_regs_port_cfg[p].msix_enable;
        function_mask_q[p] <= ctl_regs_port_cfg[p].msix_function_mask;
      end
      credit_q <= msix_regs_credit;
    end
  end

  // table writes
  assign port = engine_msix_sel.port;
  assign vector = engine_msix_sel.index[6:2];
  assign word = engine_msix_sel.index[1:0];
  assign table_write = engine_msix_write && !engine_msix_sel.index[7];

  // each byte lane is written on its own, so a write never reads the entry it changes
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_table
    for (genvar v = 0; v < MSIX_VECTORS; v++) begin : g_table_vector
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          address_q[p][v] <= '0;
          data_q[p][v] <= '0;
        end else if (table_write && port == kntb_port_t'(p) && vector == vector_t'(v)) begin
          for (int lane = 0; lane < BE_W; lane++) begin
            if (engine_msix_be[lane]) begin
              case (word)
                2'd0: begin
                  if (lane == 0) begin
                    address_q[p][v][7:2] <= engine_msix_wdata[7:2];
                  end else begin
                    address_q[p][v][lane*8+:8] <= engine_msix_wdata[lane*8+:8];
                  end
                end
                2'd1: address_q[p][v][32+lane*8+:8] <= engine_msix_wdata[lane*8+:8];
                2'd2: data_q[p][v][lane*8+:8] <= engine_msix_wdata[lane*8+:8];
                default: begin
                end
              endcase
            end
          end
        end
      end
    end
  end

  // every vector is masked after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (table_write && word == 2'd3 && engine_msix_be[0]) begin
      mask_q[port][vector] <= engine_msix_wdata[0];
    end
  end

  // round robin over pending vectors
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      vectors_t ready;
      vectors_t upper;
      vectors_t chosen;
      ready = pending_q[p] & ~mask_q[p];
      upper = ready & after_q[p];
      chosen = (upper != '0) ? upper : ready;
      send[p] = enable_q[p] && !function_mask_q[p] && slots_q[p] != '0 && ready != '0;
      send_vector[p] = '0;
      for (int v = MSIX_VECTORS - 1; v >= 0; v--) begin
        if (chosen[v]) begin
          send_vector[p] = vector_t'(v);
        end
      end
      // every vector above the lowest chosen one, as a prefix or, so no decode of the vector number
      after_d[p][0] = 1'b0;
      for (int v = 1; v < MSIX_VECTORS; v++) begin
        after_d[p][v] = after_d[p][v-1] | chosen[v-1];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_after
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        after_q[p] <= '1;
      end else if (send[p]) begin
        after_q[p] <= after_d[p];
      end
    end
  end

  // a raise in the cycle its vector is sent stays pending, so a second write follows
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pending_d[p] = pending_q[p];
      if (send[p]) begin
        pending_d[p][send_vector[p]] = 1'b0;
      end
      if (doorbell_msix_raise.valid && doorbell_msix_raise.port == kntb_port_t'(p) && enable_q[p]) begin
        pending_d[p][doorbell_msix_raise.vector] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // one slot per write queued in the msix unit, returned when the egress takes it
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slots
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slots_q[p] <= slots_t'(MSIX_SLOTS);
      end else if (send[p] != credit_q[p]) begin
        slots_q[p] <= send[p] ? slots_q[p] - 1'b1 : slots_q[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= '0;
      req_q <= '0;
    end else begin
      req_valid_q <= send;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (send[p]) begin
          req_q[p].addr <= address_q[p][send_vector[p]];
          req_q[p].data <= data_q[p][send_vector[p]];
        end
      end
    end
  end

  assign regs_msix_req_valid = req_valid_q;
  assign regs_msix_req = req_q;

  // read of the second stage
  kntb_port_t read_port;
  vector_t read_vector;

  assign read_port   = engine_msix_read_sel.port;
  assign read_vector = engine_msix_read_sel.index[6:2];

  always_comb begin
    msix_engine_rdata = '0;
    if (engine_msix_read_sel.index[7]) begin
      // upper half of the pending qword reads as zero
      if (!engine_msix_read_sel.index[0]) begin
        msix_engine_rdata = pending_q[read_port];
      end
    end else begin
      case (engine_msix_read_sel.index[1:0])
        2'd0: msix_engine_rdata = {address_q[read_port][read_vector][31:2], 2'b00};
        2'd1: msix_engine_rdata = address_q[read_port][read_vector][63:32];
        2'd2: msix_engine_rdata = data_q[read_port][read_vector];
        default: msix_engine_rdata = {31'd0, mask_q[read_port][read_vector]};
      endcase
    end
  end

  logic unused_bits;
  assign unused_bits = ^{ctl_regs_port_cfg, engine_msix_sel.kind, engine_msix_read_sel.kind};

endmodule

module kntb_regs_lookup
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // a segment read executes and waits for its data
  input logic engine_seg_read,
  input kntb_reg_sel_t engine_sel,
  output logic lookup_engine_seg_done,
  output logic [63:0] lookup_read_segment,

  // read back from the translation rams
  output logic [NUM_PORTS-1:0] regs_ing_seg_rd_req,
  output logic [NUM_PORTS-1:0][SEG_W-1:0] regs_ing_seg_rd_index,
  input logic [NUM_PORTS-1:0] ing_regs_seg_rd_valid,
  input logic [NUM_PORTS-1:0][63:0] ing_regs_seg_rd_data
);

  logic [NUM_PORTS-1:0] seg_rd_req_q;
  logic [NUM_PORTS-1:0] seg_rd_req_d;
  logic [NUM_PORTS-1:0][SEG_W-1:0] seg_rd_index_q;
  logic seg_rd_pending_q;
  logic seg_rd_done_q;
  logic [63:0] seg_rd_data_q;

  // one read back at a time, held until the ingress answers
  always_comb begin
    seg_rd_req_d = '0;
    if (engine_seg_read && !seg_rd_pending_q && !seg_rd_done_q) begin
      seg_rd_req_d[engine_sel.port] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_rd_req_q <= '0;
      seg_rd_index_q <= '0;
      seg_rd_pending_q <= 1'b0;
      seg_rd_done_q <= 1'b0;
    end else begin
      seg_rd_req_q <= seg_rd_req_d;
      if (seg_rd_req_d != '0) begin
        seg_rd_index_q[engine_sel.port] <= engine_sel.index;
        seg_rd_pending_q <= 1'b1;
      end else if (seg_rd_pending_q && ing_regs_seg_rd_valid[engine_sel.port]) begin
        seg_rd_pending_q <= 1'b0;
        seg_rd_done_q <= 1'b1;
      end else if (seg_rd_done_q) begin
        seg_rd_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_rd_pending_q && ing_regs_seg_rd_valid[engine_sel.port]) begin
      seg_rd_data_q <= ing_regs_seg_rd_data[engine_sel.port];
    end
  end

  assign lookup_engine_seg_done = seg_rd_done_q;
  assign lookup_read_segment = seg_rd_data_q;
  assign regs_ing_seg_rd_req = seg_rd_req_q;
  assign regs_ing_seg_rd_index = seg_rd_index_q;

  logic unused_sel;
  assign unused_sel = ^engine_sel.kind;

endmodule

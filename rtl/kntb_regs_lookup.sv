module kntb_regs_lookup
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // segment and counter reads
  input logic engine_remote_read,
  input kntb_reg_sel_t engine_sel,
  input logic [REQUESTER_W-1:0] engine_requester,
  output logic lookup_engine_done,
  output logic [63:0] lookup_read_data,

  // read back from the translation rams
  output logic [NUM_PORTS-1:0] regs_ing_seg_rd_req,
  output logic [NUM_PORTS-1:0][SEG_W-1:0] regs_ing_seg_rd_index,
  input logic [NUM_PORTS-1:0] ing_regs_seg_rd_valid,
  input logic [NUM_PORTS-1:0][63:0] ing_regs_seg_rd_data,

  // read of the statistics unit
  output logic regs_stats_rd_valid,
  output kntb_stats_rd_req_t regs_stats_rd_req,
  input logic stats_regs_rd_valid,
  input logic [REG_DATA_W-1:0] stats_regs_rd_data
);

  logic stats_read;
  logic [NUM_PORTS-1:0] seg_rd_req_q;
  logic [NUM_PORTS-1:0] seg_rd_req_d;
  logic [NUM_PORTS-1:0][SEG_W-1:0] seg_rd_index_q;
  logic stats_rd_valid_q;
  kntb_stats_rd_req_t stats_rd_req_q;
  logic pending_q;
  logic done_q;
  logic answer;
  logic [63:0] data_q;

  assign stats_read = engine_sel.kind == REG_STATS;

  // one read at a time, held until its unit answers
  always_comb begin
    seg_rd_req_d = '0;
    if (engine_remote_read && !stats_read && !pending_q && !done_q) begin
      seg_rd_req_d[engine_sel.port] = 1'b1;
    end
  end

  assign answer = pending_q
      && (stats_read ? stats_regs_rd_valid : ing_regs_seg_rd_valid[engine_sel.port]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_rd_req_q <= '0;
      seg_rd_index_q <= '0;
      stats_rd_valid_q <= 1'b0;
      stats_rd_req_q <= '0;
      pending_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      seg_rd_req_q <= seg_rd_req_d;
      stats_rd_valid_q <= 1'b0;
      if (engine_remote_read && !pending_q && !done_q) begin
        pending_q <= 1'b1;
        if (stats_read) begin
          stats_rd_valid_q <= 1'b1;
          stats_rd_req_q <= '{
            reader: STATS_READER_W'(engine_requester),
            source: engine_sel.port,
            dest: engine_sel.index[4:3],
            counter: kntb_stats_counter_e'(engine_sel.index[2:1]),
            high: engine_sel.index[0]
          };
        end else begin
          seg_rd_index_q[engine_sel.port] <= engine_sel.index;
        end
      end else if (answer) begin
        pending_q <= 1'b0;
        done_q <= 1'b1;
      end else if (done_q) begin
        done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (answer) begin
      data_q <= stats_read ? 64'(stats_regs_rd_data) : ing_regs_seg_rd_data[engine_sel.port];
    end
  end

  assign lookup_engine_done = done_q;
  assign lookup_read_data = data_q;
  assign regs_ing_seg_rd_req = seg_rd_req_q;
  assign regs_ing_seg_rd_index = seg_rd_index_q;
  assign regs_stats_rd_valid = stats_rd_valid_q;
  assign regs_stats_rd_req = stats_rd_req_q;

endmodule

module kntb_stats
  import kntb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] egr_stats_valid,
    input kntb_port_t [NUM_PORTS-1:0] egr_stats_source,
    input logic [NUM_PORTS-1:0][STATS_BYTES_W-1:0] egr_stats_bytes,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] egr_stats_stall,

    input logic regs_stats_rd_valid,
    input kntb_stats_rd_req_t regs_stats_rd_req,
    output logic stats_regs_rd_valid,
    output logic [REG_DATA_W-1:0] stats_regs_rd_data
);

  localparam int unsigned HALF_CNT_W = STATS_CNT_W / 2;
  localparam int unsigned NUM_COUNTERS = 3;
  localparam int unsigned HIGH_WORD_W = STATS_CNT_W - REG_DATA_W;

  // one counter as two halves and the carry between them
  typedef struct packed {
    logic [HALF_CNT_W-1:0] high;
    logic carry;
    logic [HALF_CNT_W-1:0] low;
  } split_count_t;

  // entry registers
  logic [NUM_PORTS-1:0] valid_q;
  kntb_port_t [NUM_PORTS-1:0] source_q;
  logic [NUM_PORTS-1:0][STATS_BYTES_W-1:0] bytes_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] stall_q;

  // counters, indexed [source][dest][counter]
  split_count_t [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_COUNTERS-1:0] count_q;

  // read pipeline
  logic read_valid_q;
  kntb_stats_rd_req_t read_req_q;
  split_count_t [NUM_COUNTERS-1:0] read_pair;
  split_count_t read_count;
  logic select_valid_q;
  logic [STATS_READER_W-1:0] select_reader_q;
  logic select_word_high_q;
  split_count_t select_count_q;
  logic [HALF_CNT_W-1:0] select_high;
  logic [STATS_CNT_W-1:0] select_value;
  logic [STATS_READERS-1:0][HIGH_WORD_W-1:0] latch_q;
  logic [HIGH_WORD_W-1:0] latch_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      source_q <= '0;
      bytes_q  <= '0;
      stall_q  <= '0;
    end else begin
      valid_q  <= egr_stats_valid;
      source_q <= egr_stats_source;
      bytes_q  <= egr_stats_bytes;
      stall_q  <= egr_stats_stall;
    end
  end

  // counting
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    for (genvar dest = 0; dest < NUM_PORTS; dest++) begin : g_dest
      logic hit;
      logic [NUM_COUNTERS-1:0][STATS_BYTES_W-1:0] increment;

      assign hit = valid_q[dest] && (source_q[dest] == PORT_W'(source));
      assign increment[STATS_BYTES] = hit ? bytes_q[dest] : '0;
      assign increment[STATS_TLPS] = STATS_BYTES_W'(hit);
      assign increment[STATS_STALLS] = STATS_BYTES_W'(stall_q[dest][source]);

      for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q[source][dest][counter] <= '0;
          end else begin
            {count_q[source][dest][counter].carry, count_q[source][dest][counter].low} <=
                {1'b0, count_q[source][dest][counter].low} + (HALF_CNT_W + 1)'(increment[counter]);
            count_q[source][dest][counter].high <=
                count_q[source][dest][counter].high + HALF_CNT_W'(count_q[source][dest][counter].carry);
          end
        end
      end
    end
  end

  // request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_req_q   <= '0;
    end else begin
      read_valid_q <= regs_stats_rd_valid;
      if (regs_stats_rd_valid) begin
        read_req_q <= regs_stats_rd_req;
      end
    end
  end

  // counter select
  assign read_pair = count_q[read_req_q.source][read_req_q.dest];

  always_comb begin
    case (read_req_q.counter)
      STATS_BYTES: read_count = read_pair[STATS_BYTES];
      STATS_TLPS: read_count = read_pair[STATS_TLPS];
      STATS_STALLS: read_count = read_pair[STATS_STALLS];
      default: read_count = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_reader_q <= '0;
      select_word_high_q <= 1'b0;
      select_count_q <= '0;
    end else begin
      select_valid_q <= read_valid_q;
      if (read_valid_q) begin
        select_reader_q <= read_req_q.reader;
        select_word_high_q <= read_req_q.high;
        select_count_q <= read_count;
      end
    end
  end

  // pending carry and word
  assign select_high  = select_count_q.high + HALF_CNT_W'(select_count_q.carry);
  assign select_value = {select_high, select_count_q.low};

  // readers above the last one read zero and latch nothing
  always_comb begin
    latch_word = '0;
    for (int reader = 0; reader < STATS_READERS; reader++) begin
      if (select_reader_q == STATS_READER_W'(reader)) begin
        latch_word = latch_q[reader];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_q <= '0;
      stats_regs_rd_valid <= 1'b0;
      stats_regs_rd_data <= '0;
    end else begin
      stats_regs_rd_valid <= select_valid_q;
      if (select_valid_q) begin
        if (select_word_high_q) begin
          stats_regs_rd_data <= REG_DATA_W'(latch_word);
        end else begin
          stats_regs_rd_data <= select_value[REG_DATA_W-1:0];
        end
      end
      for (int reader = 0; reader < STATS_READERS; reader++) begin
        if (select_valid_q && !select_word_high_q && (select_reader_q == STATS_READER_W'(reader))) begin
          latch_q[reader] <= select_value[STATS_CNT_W-1:REG_DATA_W];
        end
      end
    end
  end

endmodule

module kntb_cellbuf_credit
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned WQ_DEPTH = 8,
    localparam int unsigned COUNT_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0][CELL_CNT_W-1:0] cfg_dest_cap,
    input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] cfg_cell_reserve,
    input logic [NUM_CLASSES-1:0][DESC_CNT_W-1:0] cfg_desc_reserve,
    input logic [CELL_CNT_W-1:0] cfg_split_pool,
    input logic enable,

    // header arrivals and cell writes
    input logic [NUM_SLOTS-1:0] arrival_valid,
    input kntb_class_e [NUM_SLOTS-1:0] arrival_class,
    input logic [NUM_SLOTS-1:0][7:0] arrival_data_credits,
    input logic [NUM_SLOTS-1:0] cell_write,

    // header ends
    input logic enq_fire,
    input kntb_port_t enq_dest,
    input kntb_class_e enq_queue_class,
    input kntb_tlp_type_e enq_tlp_type,
    input logic [LEN_W-1:0] enq_length,
    input logic header_drop_fire,

    // descriptor frees
    input logic [NUM_PORTS-1:0] release_valid,
    input kntb_class_e [NUM_PORTS-1:0] release_credit_class,
    input logic [NUM_PORTS-1:0][TLP_CELL_CNT_W-1:0] release_cells,
    input kntb_port_t [NUM_PORTS-1:0] release_dest,
    input kntb_class_e [NUM_PORTS-1:0] release_queue_class,

    input logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count,

    output kntb_credit_inc_t [NUM_CLASSES-1:0] ntb_ctl_rx_credit,

    // accounting state for the checker
    output logic signed [COUNT_W-1:0] committed_cells,
    output logic signed [COUNT_W-1:0] committed_headers,
    output logic [COUNT_W-1:0] headers_in_flight,
    output logic pool_overcommitted
);

  localparam int unsigned TLP_CELLS_LOG2 = $clog2(MAX_TLP_CELLS);
  localparam int unsigned HDR_STEP = 12;
  localparam int unsigned DATA_STEP = 64;
  localparam int unsigned OUT_HDR_MAX = 24;
  localparam int unsigned OUT_HDR_MAX_NP = 12;
  localparam int unsigned OUT_CELL_MAX = 96;
  localparam int unsigned OUT_CELL_MAX_NP = 4;
  // registered stages between the accounting state and the grant decision
  localparam int unsigned GRANT_STAGES = 8;
  localparam int unsigned WINDOW_W = $clog2(GRANT_STAGES + 2);
  localparam int unsigned EXCESS_MAX = WQ_DEPTH - 2;
  localparam int unsigned DEFAULT_CELL_RESERVE = 32;
  localparam int unsigned DEFAULT_DESC_RESERVE = 16;
  localparam int unsigned DEFAULT_DEST_CAP = 256;
  localparam int unsigned HDR_FIFO_DEPTH = HDR_QUEUE_DEPTH;
  localparam int unsigned HDR_FIFO_W = $clog2(HDR_FIFO_DEPTH);

  typedef logic signed [COUNT_W-1:0] count_t;
  typedef logic [TLP_CELL_CNT_W-1:0] cells_t;

  typedef struct packed {
    kntb_class_e tlp_class;
    cells_t cells;
  } header_charge_t;

  function automatic cells_t charge_cells(input logic [7:0] credits);
    return cells_t'((10'(credits) + 10'd3) >> 2);
  endfunction

  function automatic count_t max_count(input count_t first, input count_t second);
    return (first > second) ? first : second;
  endfunction

  function automatic count_t min_count(input count_t first, input count_t second);
    return (first < second) ? first : second;
  endfunction

  // configuration with defaults for zero fields
  count_t [NUM_CLASSES-1:0] cell_reserve;
  count_t [NUM_CLASSES-1:0] desc_reserve;
  count_t [NUM_PORTS-1:0] dest_cap;
  count_t cell_pool;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cell_reserve[cls] = (cfg_cell_reserve[cls] == '0)
          ? COUNT_W'(DEFAULT_CELL_RESERVE) : COUNT_W'(cfg_cell_reserve[cls]);
      desc_reserve[cls] = (cfg_desc_reserve[cls] == '0)
          ? COUNT_W'(DEFAULT_DESC_RESERVE) : COUNT_W'(cfg_desc_reserve[cls]);
    end
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      dest_cap[dest] = (cfg_dest_cap[dest] == '0)
          ? COUNT_W'(DEFAULT_DEST_CAP) : COUNT_W'(cfg_dest_cap[dest]);
    end
    cell_pool = COUNT_W'(NUM_CELLS) - COUNT_W'(cfg_split_pool);
  end

  // arrivals and header ends are registered once; the ends keep their order
  // behind the arrivals because both take the same delay
  logic [NUM_SLOTS-1:0] arrival_valid_q;
  kntb_class_e [NUM_SLOTS-1:0] arrival_class_q;
  logic [NUM_SLOTS-1:0][7:0] arrival_credits_q;
  cells_t [NUM_SLOTS-1:0] arrival_cells_q;
  logic enq_fire_q;
  kntb_port_t enq_dest_q;
  kntb_class_e enq_queue_class_q;
  kntb_class_e enq_credit_class_q;
  cells_t enq_cells_q;
  logic header_drop_fire_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid_q <= '0;
      enq_fire_q <= 1'b0;
      header_drop_fire_q <= 1'b0;
    end else begin
      arrival_valid_q <= arrival_valid;
      enq_fire_q <= enq_fire;
      header_drop_fire_q <= header_drop_fire;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (arrival_valid[slot]) begin
        arrival_class_q[slot]   <= arrival_class[slot];
        arrival_credits_q[slot] <= arrival_data_credits[slot];
        arrival_cells_q[slot]   <= charge_cells(arrival_data_credits[slot]);
      end
    end
    if (enq_fire) begin
      enq_dest_q <= enq_dest;
      enq_queue_class_q <= enq_queue_class;
      enq_credit_class_q <= tlp_class(enq_tlp_type);
      enq_cells_q <= tlp_has_data(enq_tlp_type) ? charge_cells(data_credits(enq_length)) : '0;
    end
  end

  // header charges in arrival order, returned when the header ends
  header_charge_t charge_fifo_q[HDR_FIFO_DEPTH];
  logic [HDR_FIFO_W-1:0] charge_head_q;
  logic [HDR_FIFO_W-1:0] charge_tail_q;
  logic [1:0] charge_pop_count;
  header_charge_t [1:0] charge_pop;

  assign charge_pop_count = 2'(enq_fire_q) + 2'(header_drop_fire_q);
  assign charge_pop[0] = charge_fifo_q[charge_head_q];
  assign charge_pop[1] = charge_fifo_q[charge_head_q+HDR_FIFO_W'(1)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_head_q <= '0;
      charge_tail_q <= '0;
    end else begin
      charge_head_q <= charge_head_q + HDR_FIFO_W'(charge_pop_count);
      charge_tail_q <= charge_tail_q + HDR_FIFO_W'(2'(arrival_valid_q[0]) + 2'(arrival_valid_q[1]));
    end
  end

  always_ff @(posedge clk) begin
    if (arrival_valid_q[0]) begin
      charge_fifo_q[charge_tail_q] <= '{arrival_class_q[0], arrival_cells_q[0]};
    end
    if (arrival_valid_q[1]) begin
      charge_fifo_q[charge_tail_q+HDR_FIFO_W'(arrival_valid_q[0])] <= '{
          arrival_class_q[1],
          arrival_cells_q[1]
      };
    end
  end

  // accounting
  count_t [NUM_CLASSES-1:0] flight_cells_q;
  count_t [NUM_CLASSES-1:0] flight_headers_q;
  count_t [NUM_CLASSES-1:0] queued_cells_q;
  count_t [NUM_CLASSES-1:0] queued_descs_q;
  count_t [NUM_CLASSES-1:0] out_headers_q;
  count_t [NUM_CLASSES-1:0] out_data_q;
  count_t owed_cells_q;
  count_t [NUM_PORTS-1:0] dest_cells_q;
  count_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] dest_descs_q;

  kntb_credit_inc_t [NUM_CLASSES-1:0] grant_q;
  kntb_credit_inc_t [NUM_CLASSES-1:0] grant_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_cells_q <= '0;
      flight_headers_q <= '0;
      queued_cells_q <= '0;
      queued_descs_q <= '0;
      out_headers_q <= '0;
      out_data_q <= '0;
      owed_cells_q <= '0;
      dest_cells_q <= '0;
      dest_descs_q <= '0;
    end else begin
      count_t owed;
      owed = owed_cells_q;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        owed = owed - COUNT_W'(cell_write[slot]);
        if (arrival_valid_q[slot]) begin
          owed = owed + COUNT_W'(arrival_cells_q[slot]);
        end
      end
      owed_cells_q <= owed;

      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        count_t flight_cells;
        count_t flight_headers;
        count_t queued_cells;
        count_t queued_descs;
        count_t out_headers;
        count_t out_data;
        flight_cells = flight_cells_q[cls];
        flight_headers = flight_headers_q[cls];
        queued_cells = queued_cells_q[cls];
        queued_descs = queued_descs_q[cls];
        out_headers = out_headers_q[cls] + COUNT_W'(grant_d[cls].hdr);
        out_data = out_data_q[cls] + COUNT_W'(grant_d[cls].data);
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (arrival_valid_q[slot] && arrival_class_q[slot] == kntb_class_e'(cls)) begin
            flight_cells = flight_cells + COUNT_W'(arrival_cells_q[slot]);
            flight_headers = flight_headers + COUNT_W'(1);
            out_headers = out_headers - COUNT_W'(1);
            out_data = out_data - COUNT_W'(arrival_credits_q[slot]);
          end
        end
        for (int pop = 0; pop < 2; pop++) begin
          if (charge_pop_count > 2'(pop) && charge_pop[pop].tlp_class == kntb_class_e'(cls)) begin
            flight_cells   = flight_cells - COUNT_W'(charge_pop[pop].cells);
            flight_headers = flight_headers - COUNT_W'(1);
          end
        end
        if (enq_fire_q && enq_credit_class_q == kntb_class_e'(cls)) begin
          queued_cells = queued_cells + COUNT_W'(enq_cells_q);
          queued_descs = queued_descs + COUNT_W'(1);
        end
        for (int client = 0; client < NUM_PORTS; client++) begin
          if (release_valid[client] && release_credit_class[client] == kntb_class_e'(cls)) begin
            queued_cells = queued_cells - COUNT_W'(release_cells[client]);
            queued_descs = queued_descs - COUNT_W'(1);
          end
        end
        flight_cells_q[cls] <= flight_cells;
        flight_headers_q[cls] <= flight_headers;
        queued_cells_q[cls] <= queued_cells;
        queued_descs_q[cls] <= queued_descs;
        out_headers_q[cls] <= out_headers;
        out_data_q[cls] <= out_data;
      end

      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        count_t dest_cells;
        dest_cells = dest_cells_q[dest];
        if (enq_fire_q && enq_dest_q == kntb_port_t'(dest)) begin
          dest_cells = dest_cells + COUNT_W'(enq_cells_q);
        end
        for (int client = 0; client < NUM_PORTS; client++) begin
          if (release_valid[client] && release_dest[client] == kntb_port_t'(dest)) begin
            dest_cells = dest_cells - COUNT_W'(release_cells[client]);
          end
        end
        dest_cells_q[dest] <= dest_cells;
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          count_t dest_descs;
          dest_descs = dest_descs_q[dest][cls];
          if (enq_fire_q && enq_dest_q == kntb_port_t'(dest)
              && enq_queue_class_q == kntb_class_e'(cls)) begin
            dest_descs = dest_descs + COUNT_W'(1);
          end
          for (int client = 0; client < NUM_PORTS; client++) begin
            if (release_valid[client] && release_dest[client] == kntb_port_t'(dest)
                && release_queue_class[client] == kntb_class_e'(cls)) begin
              dest_descs = dest_descs - COUNT_W'(1);
            end
          end
          dest_descs_q[dest][cls] <= dest_descs;
        end
      end
    end
  end

  // grant pipeline, one stage per add. It works on state that is GRANT_STAGES
  // decisions old, so the decision takes off what was granted since, and a class
  // is granted again only once its own last grant is in that state.

  count_t [NUM_CLASSES-1:0] cell_use_s1;
  count_t [NUM_CLASSES-1:0] desc_use_s1;
  count_t [NUM_CLASSES-1:0] out_data_cells_s1;
  count_t [NUM_CLASSES-1:0] out_headers_s1;
  count_t headers_used_s1;
  count_t [NUM_CLASSES-1:0] bank_out_cells_s1;
  count_t owed_cells_s1;
  count_t bank_total_s1;
  count_t bank_most_s1;
  logic [NUM_CLASSES-1:0] capped_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_use_s1 <= '0;
      desc_use_s1 <= '0;
      out_data_cells_s1 <= '0;
      out_headers_s1 <= '0;
      headers_used_s1 <= '0;
      bank_out_cells_s1 <= '0;
      owed_cells_s1 <= '0;
      bank_total_s1 <= '0;
      bank_most_s1 <= '0;
      capped_s1 <= '0;
    end else begin
      count_t headers_used;
      count_t bank_total;
      count_t bank_most;
      headers_used = '0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        count_t out_cells;
        // every tlp with data takes a header, at least one data credit and at
        // most MAX_TLP_CELLS cells
        out_cells = min_count(
          min_count(
            out_headers_q[cls] + (out_data_q[cls] >>> 2), out_data_q[cls]
          ),
          out_headers_q[cls] <<< TLP_CELLS_LOG2
        );
        out_data_cells_s1[cls] <= out_data_q[cls] >>> 2;
        out_headers_s1[cls] <= out_headers_q[cls];
        cell_use_s1[cls] <= flight_cells_q[cls] + queued_cells_q[cls] + out_cells;
        desc_use_s1[cls] <= flight_headers_q[cls] + queued_descs_q[cls] + out_headers_q[cls];
        headers_used = headers_used + flight_headers_q[cls] + out_headers_q[cls];
        bank_out_cells_s1[cls] <= out_cells;
      end
      headers_used_s1 <= headers_used;
      owed_cells_s1   <= owed_cells_q;
      bank_total = '0;
      bank_most  = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_total = bank_total + COUNT_W'(bank_free_count[bank]);
        bank_most  = max_count(bank_most, COUNT_W'(bank_free_count[bank]));
      end
      bank_total_s1 <= bank_total;
      bank_most_s1  <= bank_most;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        logic capped;
        capped = 1'b0;
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          if (dest != PORT && dest_cells_q[dest] >= dest_cap[dest]
              && dest_descs_q[dest][cls] != '0) begin
            capped = 1'b1;
          end
        end
        capped_s1[cls] <= capped;
      end
    end
  end

  // stage 2: reserves and the bank balance limit
  count_t [NUM_CLASSES-1:0] cell_use_s2;
  count_t [NUM_CLASSES-1:0] desc_use_s2;
  count_t [NUM_CLASSES-1:0] cell_charge_s2;
  count_t [NUM_CLASSES-1:0] desc_charge_s2;
  count_t [NUM_CLASSES-1:0] out_data_cells_s2;
  count_t [NUM_CLASSES-1:0] out_headers_s2;
  count_t header_slack_s2;
  count_t pending_cells_s2;
  count_t bank_usable_s2;
  logic [NUM_CLASSES-1:0] capped_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_use_s2 <= '0;
      desc_use_s2 <= '0;
      cell_charge_s2 <= '0;
      desc_charge_s2 <= '0;
      out_data_cells_s2 <= '0;
      out_headers_s2 <= '0;
      header_slack_s2 <= '0;
      pending_cells_s2 <= '0;
      bank_usable_s2 <= '0;
      capped_s2 <= '0;
    end else begin
      count_t bank_rest;
      bank_rest = bank_total_s1 - bank_most_s1;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cell_charge_s2[cls] <= max_count(cell_use_s1[cls], cell_reserve[cls]);
        desc_charge_s2[cls] <= max_count(desc_use_s1[cls], desc_reserve[cls]);
      end
      cell_use_s2 <= cell_use_s1;
      desc_use_s2 <= desc_use_s1;
      out_data_cells_s2 <= out_data_cells_s1;
      out_headers_s2 <= out_headers_s1;
      header_slack_s2 <= COUNT_W'(HDR_QUEUE_DEPTH) - headers_used_s1;
      pending_cells_s2 <= owed_cells_s1 + bank_out_cells_s1[CLS_P] + bank_out_cells_s1[CLS_NP]
          + bank_out_cells_s1[CLS_CPL];
      // cells of the fullest bank beyond what the others can pair with count up to EXCESS_MAX
      bank_usable_s2 <= (bank_most_s1 <= bank_rest) ? bank_total_s1 : (bank_rest <<< 1) + min_count(
          bank_most_s1 - bank_rest, COUNT_W'(EXCESS_MAX)
      );
      capped_s2 <= capped_s1;
    end
  end

  // stage 3: slack of every pool
  count_t cell_slack_s3;
  count_t desc_slack_s3;
  count_t bank_slack_s3;
  count_t header_slack_s3;
  count_t [NUM_CLASSES-1:0] cell_own_s3;
  count_t [NUM_CLASSES-1:0] desc_own_s3;
  count_t [NUM_CLASSES-1:0] cell_cap_s3;
  count_t [NUM_CLASSES-1:0] unlock_s3;
  count_t [NUM_CLASSES-1:0] out_headers_s3;
  count_t [NUM_CLASSES-1:0] header_cap_s3;
  logic [NUM_CLASSES-1:0] capped_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_slack_s3 <= '0;
      desc_slack_s3 <= '0;
      bank_slack_s3 <= '0;
      header_slack_s3 <= '0;
      cell_own_s3 <= '0;
      desc_own_s3 <= '0;
      cell_cap_s3 <= '0;
      unlock_s3 <= '0;
      out_headers_s3 <= '0;
      header_cap_s3 <= '0;
      capped_s3 <= '0;
    end else begin
      count_t cell_charge;
      count_t desc_charge;
      cell_charge = '0;
      desc_charge = '0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cell_charge = cell_charge + cell_charge_s2[cls];
        desc_charge = desc_charge + desc_charge_s2[cls];
        cell_own_s3[cls] <= cell_charge_s2[cls] - cell_use_s2[cls];
        desc_own_s3[cls] <= desc_charge_s2[cls] - desc_use_s2[cls];
        cell_cap_s3[cls] <= COUNT_W'((cls == int'(CLS_NP)) ? OUT_CELL_MAX_NP : OUT_CELL_MAX)
            - out_data_cells_s2[cls];
        unlock_s3[cls] <= out_data_cells_s2[cls];
        out_headers_s3[cls] <= out_headers_s2[cls];
        header_cap_s3[cls] <= COUNT_W'((cls == int'(CLS_NP)) ? OUT_HDR_MAX_NP : OUT_HDR_MAX)
            - out_headers_s2[cls];
      end
      cell_slack_s3 <= cell_pool - cell_charge;
      desc_slack_s3 <= COUNT_W'(NUM_DESCS) - desc_charge;
      bank_slack_s3 <= bank_usable_s2 - pending_cells_s2;
      header_slack_s3 <= header_slack_s2;
      capped_s3 <= capped_s2;
    end
  end

  // stage 4: room per class
  count_t [NUM_CLASSES-1:0] cell_room_s4;
  count_t [NUM_CLASSES-1:0] header_room_s4;
  count_t [NUM_CLASSES-1:0] data_cap_s4;
  count_t [NUM_CLASSES-1:0] unlock_s4;
  count_t [NUM_CLASSES-1:0] out_headers_s4;
  count_t bank_slack_s4;
  logic [NUM_CLASSES-1:0] capped_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_room_s4 <= '0;
      header_room_s4 <= '0;
      data_cap_s4 <= '0;
      unlock_s4 <= '0;
      out_headers_s4 <= '0;
      bank_slack_s4 <= '0;
      capped_s4 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cell_room_s4[cls] <= cell_slack_s3 + cell_own_s3[cls];
        data_cap_s4[cls] <= cell_cap_s3[cls];
        unlock_s4[cls] <= unlock_s3[cls];
        out_headers_s4[cls] <= out_headers_s3[cls];
        header_room_s4[cls] <= min_count(
            min_count(desc_slack_s3 + desc_own_s3[cls], header_slack_s3), header_cap_s3[cls]
        );
      end
      bank_slack_s4 <= bank_slack_s3;
      capped_s4 <= capped_s3;
    end
  end

  // stage 5: headers; one header lets at most one more tlp of up to
  // MAX_TLP_CELLS cells use the data credits already held
  count_t [NUM_CLASSES-1:0] room_s5;
  count_t [NUM_CLASSES-1:0] headers_s5;
  count_t [NUM_CLASSES-1:0] data_cells_s5;
  logic   [NUM_CLASSES-1:0] no_headers_s5;
  count_t [NUM_CLASSES-1:0] data_cap_s5;
  count_t [NUM_CLASSES-1:0] header_room_s5;
  logic   [NUM_CLASSES-1:0] capped_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_s5 <= '0;
      headers_s5 <= '0;
      data_cells_s5 <= '0;
      no_headers_s5 <= '0;
      data_cap_s5 <= '0;
      header_room_s5 <= '0;
      capped_s5 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        count_t room;
        room = min_count(cell_room_s4[cls], bank_slack_s4);
        room_s5[cls] <= room;
        headers_s5[cls] <= max_count(
            min_count(
                max_count(
                    room >>> TLP_CELLS_LOG2, room - unlock_s4[cls]
                ),
                min_count(
                    header_room_s4[cls], COUNT_W'(HDR_STEP))
            ),
            '0
        );
        data_cells_s5[cls] <= unlock_s4[cls];
        no_headers_s5[cls] <= out_headers_s4[cls] == '0;
        data_cap_s5[cls] <= data_cap_s4[cls];
        header_room_s5[cls] <= header_room_s4[cls];
      end
      capped_s5 <= capped_s4;
    end
  end

  // stage 6: data; b data credits add at most b cells once a header is held,
  // and none without one
  count_t [NUM_CLASSES-1:0] header_grant_s6;
  count_t [NUM_CLASSES-1:0] data_grant_s6;
  count_t [NUM_CLASSES-1:0] header_cost_s6;
  logic   [NUM_CLASSES-1:0] free_data_s6;
  count_t [NUM_CLASSES-1:0] room_s6;
  count_t [NUM_CLASSES-1:0] header_room_s6;
  logic   [NUM_CLASSES-1:0] capped_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_grant_s6 <= '0;
      data_grant_s6 <= '0;
      header_cost_s6 <= '0;
      free_data_s6 <= '0;
      room_s6 <= '0;
      header_room_s6 <= '0;
      capped_s6 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        count_t header_cost;
        count_t data_limit;
        header_cost = min_count(headers_s5[cls] <<< 3, headers_s5[cls] + data_cells_s5[cls]);
        data_limit  = min_count(data_cap_s5[cls] <<< 2, COUNT_W'(DATA_STEP));
        header_grant_s6[cls] <= headers_s5[cls];
        data_grant_s6[cls] <= (no_headers_s5[cls] && headers_s5[cls] == '0) ? data_limit
            : max_count(
            min_count(room_s5[cls] - header_cost, data_limit), '0
        );
        header_cost_s6[cls] <= (no_headers_s5[cls] && headers_s5[cls] == '0) ? '0 : header_cost;
        free_data_s6[cls] <= no_headers_s5[cls] && headers_s5[cls] == '0;
        room_s6[cls] <= room_s5[cls];
        header_room_s6[cls] <= header_room_s5[cls];
      end
      capped_s6 <= capped_s5;
    end
  end

  // stage 7: worst-case cells of the grant. Data credits granted while the
  // class holds no header cost nothing, because the header that later uses
  // them is charged for them.
  count_t [NUM_CLASSES-1:0] header_grant_s7;
  count_t [NUM_CLASSES-1:0] data_grant_s7;
  count_t [NUM_CLASSES-1:0] cost_s7;
  count_t [NUM_CLASSES-1:0] room_s7;
  count_t [NUM_CLASSES-1:0] header_room_s7;
  logic   [NUM_CLASSES-1:0] wants_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_grant_s7 <= '0;
      data_grant_s7 <= '0;
      cost_s7 <= '0;
      room_s7 <= '0;
      header_room_s7 <= '0;
      wants_s7 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        header_grant_s7[cls] <= header_grant_s6[cls];
        data_grant_s7[cls] <= data_grant_s6[cls];
        cost_s7[cls] <= header_cost_s6[cls] + (free_data_s6[cls] ? '0 : data_grant_s6[cls]);
        room_s7[cls] <= room_s6[cls];
        header_room_s7[cls] <= header_room_s6[cls];
        wants_s7[cls] <= !capped_s6[cls]
            && (header_grant_s6[cls] != '0 || data_grant_s6[cls] != '0);
      end
    end
  end

  // stage 8: room left once the grant is taken
  count_t [NUM_CLASSES-1:0] header_grant_s8;
  count_t [NUM_CLASSES-1:0] data_grant_s8;
  count_t [NUM_CLASSES-1:0] cost_s8;
  count_t [NUM_CLASSES-1:0] cell_margin_s8;
  count_t [NUM_CLASSES-1:0] header_margin_s8;
  logic   [NUM_CLASSES-1:0] wants_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_grant_s8 <= '0;
      data_grant_s8 <= '0;
      cost_s8 <= '0;
      cell_margin_s8 <= '0;
      header_margin_s8 <= '0;
      wants_s8 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        header_grant_s8[cls] <= header_grant_s7[cls];
        data_grant_s8[cls] <= data_grant_s7[cls];
        cost_s8[cls] <= cost_s7[cls];
        cell_margin_s8[cls] <= room_s7[cls] - cost_s7[cls];
        header_margin_s8[cls] <= header_room_s7[cls] - header_grant_s7[cls];
        wants_s8[cls] <= wants_s7[cls];
      end
    end
  end

  // grants of the last GRANT_STAGES decisions, which the stages have not seen.
  // Reserves are not split out of the window, so a grant of one class briefly
  // holds back the others even when it fits in its own reserve.
  count_t [GRANT_STAGES-1:0] window_cells_q;
  count_t [GRANT_STAGES-1:0] window_headers_q;
  count_t window_cells_sum_q;
  count_t window_headers_sum_q;
  logic [NUM_CLASSES-1:0][WINDOW_W-1:0] hold_q;

  // class choice, round robin over the classes that fit
  logic [NUM_CLASSES-1:0] class_fits;
  kntb_class_e grant_class;
  logic grant_found;
  logic [1:0] next_class_q;
  count_t grant_cost;
  count_t grant_headers;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_fits[cls] = wants_s8[cls] && hold_q[cls] == '0
          && window_cells_sum_q <= cell_margin_s8[cls]
          && window_headers_sum_q <= header_margin_s8[cls];
    end
    grant_found = 1'b0;
    grant_class = CLS_P;
    for (int offset = NUM_CLASSES - 1; offset >= 0; offset--) begin
      logic [1:0] candidate;
      candidate = 2'((int'(next_class_q) + offset) % NUM_CLASSES);
      if (class_fits[candidate]) begin
        grant_found = 1'b1;
        grant_class = kntb_class_e'(candidate);
      end
    end
    grant_found = grant_found && enable;
    grant_d = '0;
    grant_cost = '0;
    grant_headers = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (grant_found && grant_class == kntb_class_e'(cls)) begin
        grant_d[cls].hdr = HDR_CREDIT_INC_W'(header_grant_s8[cls]);
        grant_d[cls].data = DATA_CREDIT_INC_W'(data_grant_s8[cls]);
        grant_cost = cost_s8[cls];
        grant_headers = header_grant_s8[cls];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_class_q <= '0;
      grant_q <= '0;
      window_cells_q <= '0;
      window_headers_q <= '0;
      window_cells_sum_q <= '0;
      window_headers_sum_q <= '0;
      hold_q <= '0;
    end else begin
      grant_q <= grant_d;
      window_cells_q <= {window_cells_q[GRANT_STAGES-2:0], grant_cost};
      window_headers_q <= {window_headers_q[GRANT_STAGES-2:0], grant_headers};
      window_cells_sum_q <= window_cells_sum_q + grant_cost - window_cells_q[GRANT_STAGES-1];
      window_headers_sum_q <= window_headers_sum_q + grant_headers
          - window_headers_q[GRANT_STAGES-1];
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (grant_found && grant_class == kntb_class_e'(cls)) begin
          hold_q[cls] <= WINDOW_W'(GRANT_STAGES);
        end else if (hold_q[cls] != '0) begin
          hold_q[cls] <= hold_q[cls] - WINDOW_W'(1);
        end
      end
      if (grant_found) begin
        next_class_q <= (grant_class == CLS_CPL) ? 2'd0 : 2'(grant_class) + 2'd1;
      end
    end
  end

  assign ntb_ctl_rx_credit = grant_q;

  // checker view
  count_t [NUM_CLASSES-1:0] out_worst_cells;

  always_comb begin
    count_t cell_charge;
    count_t desc_charge;
    cell_charge = '0;
    desc_charge = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cell_charge = cell_charge + max_count(
          flight_cells_q[cls] + queued_cells_q[cls] + out_worst_cells[cls], cell_reserve[cls]);
      desc_charge = desc_charge + max_count(
          flight_headers_q[cls] + queued_descs_q[cls] + out_headers_q[cls], desc_reserve[cls]);
    end
    pool_overcommitted = cell_charge > cell_pool || desc_charge > COUNT_W'(NUM_DESCS);
  end

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      out_worst_cells[cls] = min_count(
        min_count(
          out_headers_q[cls] + (out_data_q[cls] >>> 2), out_data_q[cls]
        ),
        out_headers_q[cls] <<< TLP_CELLS_LOG2
      );
    end
  end

  always_comb begin
    committed_cells   = owed_cells_q;
    committed_headers = '0;
    // a header enqueued in the last cycle holds its descriptor already
    headers_in_flight = -COUNT_W'(enq_fire_q);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      committed_cells   = committed_cells + out_worst_cells[cls];
      committed_headers = committed_headers + out_headers_q[cls];
      headers_in_flight = headers_in_flight + flight_headers_q[cls];
    end
  end

endmodule

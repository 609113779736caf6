module kntb_cellbuf_credit_room
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned WQ_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // configuration with the defaults applied
    input count_t [NUM_CLASSES-1:0] cell_reserve,
    input count_t [NUM_CLASSES-1:0] desc_reserve,
    input count_t [NUM_PORTS-1:0] dest_cap,
    input count_t cell_pool,
    input count_t desc_pool,

    // accounting state
    input count_t [NUM_CLASSES-1:0] flight_cells,
    input count_t [NUM_CLASSES-1:0] flight_headers,
    input count_t [NUM_CLASSES-1:0] queued_cells,
    input count_t [NUM_CLASSES-1:0] queued_descs,
    input count_t [NUM_CLASSES-1:0] out_headers,
    input count_t [NUM_CLASSES-1:0] out_data,
    input count_t owed_cells,
    input count_t [NUM_PORTS-1:0] dest_cells,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] dest_queued,
    input logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count,

    // grant candidate of every class, from state ROOM_STAGES cycles old
    output count_t [NUM_CLASSES-1:0] header_grant,
    output count_t [NUM_CLASSES-1:0] data_grant,
    output count_t [NUM_CLASSES-1:0] grant_cost,
    output count_t [NUM_CLASSES-1:0] cell_margin,
    output count_t [NUM_CLASSES-1:0] header_margin,
    output logic   [NUM_CLASSES-1:0] grant_wanted
);

  localparam int unsigned TLP_CELLS_LOG2 = $clog2(MAX_TLP_CELLS);
  localparam int unsigned HDR_STEP = 12;
  localparam int unsigned DATA_STEP = 64;
  localparam int unsigned EXCESS_MAX = WQ_DEPTH - 2;

  typedef count_t [NUM_CLASSES-1:0] per_class_t;

  function automatic count_t max_count(input count_t first, input count_t second);
    return (first > second) ? first : second;
  endfunction

  function automatic count_t min_count(input count_t first, input count_t second);
    return (first < second) ? first : second;
  endfunction

  // hand-offs to later stages
  per_class_t [3:1] out_headers_carry;
  per_class_t [3:2] out_data_cells_carry;
  per_class_t [7:5] unlock_carry;
  per_class_t [8:6] header_room_carry;
  per_class_t [8:6] data_limit_carry;
  per_class_t [8:7] room_carry;
  logic [7:6][NUM_CLASSES-1:0] no_headers_carry;
  logic [8:2][NUM_CLASSES-1:0] capped_carry;

  // stage 1: the two bounds on the cells that outstanding credits can bring.
  // Every tlp with data takes a header, at least one data credit and at most
  // MAX_TLP_CELLS cells.
  per_class_t out_spread_s1;
  per_class_t out_bound_s1;
  per_class_t held_cells_s1;
  per_class_t desc_use_s1;
  per_class_t out_data_cells_s1;
  count_t headers_used_s1;
  count_t owed_cells_s1;
  logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_s1;
  logic [NUM_CLASSES-1:0] capped_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_spread_s1 <= '0;
      out_bound_s1 <= '0;
      held_cells_s1 <= '0;
      desc_use_s1 <= '0;
      out_data_cells_s1 <= '0;
      headers_used_s1 <= '0;
      owed_cells_s1 <= '0;
      bank_free_s1 <= '0;
      capped_s1 <= '0;
    end else begin
      count_t headers_used;
      headers_used = '0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        out_spread_s1[cls] <= out_headers[cls] + (out_data[cls] >>> 2);
        out_bound_s1[cls] <= min_count(out_data[cls], out_headers[cls] <<< TLP_CELLS_LOG2);
        held_cells_s1[cls] <= flight_cells[cls] + queued_cells[cls];
        desc_use_s1[cls] <= flight_headers[cls] + queued_descs[cls] + out_headers[cls];
        out_data_cells_s1[cls] <= out_data[cls] >>> 2;
        headers_used = headers_used + flight_headers[cls] + out_headers[cls];
      end
      headers_used_s1 <= headers_used;
      owed_cells_s1 <= owed_cells;
      bank_free_s1 <= bank_free_count;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        logic capped;
        capped = 1'b0;
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          if (dest != PORT && dest_cells[dest] >= dest_cap[dest] && dest_queued[dest][cls]) begin
            capped = 1'b1;
          end
        end
        capped_s1[cls] <= capped;
      end
    end
  end

  // stage 2: cells in use per class, and the free cells of all banks and of
  // the fullest one
  per_class_t cell_use_s2;
  per_class_t desc_use_s2;
  per_class_t out_cells_s2;
  count_t headers_used_s2;
  count_t owed_cells_s2;
  count_t bank_total_s2;
  count_t bank_most_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_use_s2 <= '0;
      desc_use_s2 <= '0;
      out_cells_s2 <= '0;
      headers_used_s2 <= '0;
      owed_cells_s2 <= '0;
      bank_total_s2 <= '0;
      bank_most_s2 <= '0;
    end else begin
      count_t bank_total;
      count_t bank_most;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        count_t out_cells;
        out_cells = min_count(out_spread_s1[cls], out_bound_s1[cls]);
        out_cells_s2[cls] <= out_cells;
        cell_use_s2[cls]  <= held_cells_s1[cls] + out_cells;
      end
      desc_use_s2 <= desc_use_s1;
      headers_used_s2 <= headers_used_s1;
      owed_cells_s2 <= owed_cells_s1;
      bank_total = '0;
      bank_most  = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_total = bank_total + COUNT_W'(bank_free_s1[bank]);
        bank_most  = max_count(bank_most, COUNT_W'(bank_free_s1[bank]));
      end
      bank_total_s2 <= bank_total;
      bank_most_s2 <= bank_most;
    end
  end

  // stage 3: reserves, and the fullest bank against the others
  per_class_t cell_use_s3;
  per_class_t desc_use_s3;
  per_class_t cell_charge_s3;
  per_class_t desc_charge_s3;
  count_t header_slack_s3;
  count_t pending_cells_s3;
  count_t bank_total_s3;
  count_t bank_rest_s3;
  count_t bank_excess_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_use_s3 <= '0;
      desc_use_s3 <= '0;
      cell_charge_s3 <= '0;
      desc_charge_s3 <= '0;
      header_slack_s3 <= '0;
      pending_cells_s3 <= '0;
      bank_total_s3 <= '0;
      bank_rest_s3 <= '0;
      bank_excess_s3 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cell_charge_s3[cls] <= max_count(cell_use_s2[cls], cell_reserve[cls]);
        desc_charge_s3[cls] <= max_count(desc_use_s2[cls], desc_reserve[cls]);
      end
      cell_use_s3 <= cell_use_s2;
      desc_use_s3 <= desc_use_s2;
      header_slack_s3 <= COUNT_W'(HDR_QUEUE_DEPTH) - headers_used_s2;
      pending_cells_s3 <= owed_cells_s2 + out_cells_s2[CLS_P] + out_cells_s2[CLS_NP]
          + out_cells_s2[CLS_CPL];
      bank_total_s3 <= bank_total_s2;
      bank_rest_s3 <= bank_total_s2 - bank_most_s2;
      bank_excess_s3 <= (bank_most_s2 <<< 1) - bank_total_s2;
    end
  end

  // stage 4: slack of every pool and the bank balance limit
  count_t cell_slack_s4;
  count_t desc_slack_s4;
  count_t bank_usable_s4;
  count_t pending_cells_s4;
  count_t header_slack_s4;
  per_class_t cell_own_s4;
  per_class_t desc_own_s4;
  per_class_t cell_cap_s4;
  per_class_t unlock_s4;
  per_class_t out_headers_s4;
  per_class_t header_cap_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_slack_s4 <= '0;
      desc_slack_s4 <= '0;
      bank_usable_s4 <= '0;
      pending_cells_s4 <= '0;
      header_slack_s4 <= '0;
      cell_own_s4 <= '0;
      desc_own_s4 <= '0;
      cell_cap_s4 <= '0;
      unlock_s4 <= '0;
      out_headers_s4 <= '0;
      header_cap_s4 <= '0;
    end else begin
      count_t cell_charge;
      count_t desc_charge;
      cell_charge = '0;
      desc_charge = '0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cell_charge = cell_charge + cell_charge_s3[cls];
        desc_charge = desc_charge + desc_charge_s3[cls];
        cell_own_s4[cls] <= cell_charge_s3[cls] - cell_use_s3[cls];
        desc_own_s4[cls] <= desc_charge_s3[cls] - desc_use_s3[cls];
        cell_cap_s4[cls] <= COUNT_W'((cls == int'(CLS_NP)) ? OUT_CELL_MAX_NP : OUT_CELL_MAX)
            - out_data_cells_carry[3][cls];
        unlock_s4[cls] <= out_data_cells_carry[3][cls];
        out_headers_s4[cls] <= out_headers_carry[3][cls];
        header_cap_s4[cls] <= COUNT_W'((cls == int'(CLS_NP)) ? OUT_HDR_MAX_NP
            : (cls == int'(CLS_CPL)) ? OUT_HDR_MAX_CPL : OUT_HDR_MAX_P)
            - out_headers_carry[3][cls];
      end
      cell_slack_s4 <= cell_pool - cell_charge;
      desc_slack_s4 <= desc_pool - desc_charge;
      // cells of the fullest bank beyond what the others can pair with count up to EXCESS_MAX
      bank_usable_s4 <= (bank_excess_s3 <= count_t'(0)) ? bank_total_s3
          : (bank_rest_s3 <<< 1) + min_count(
          bank_excess_s3, COUNT_W'(EXCESS_MAX)
      );
      pending_cells_s4 <= pending_cells_s3;
      header_slack_s4 <= header_slack_s3;
    end
  end

  // stage 5: room per class
  per_class_t cell_room_s5;
  per_class_t header_room_s5;
  per_class_t data_limit_s5;
  logic [NUM_CLASSES-1:0] no_headers_s5;
  count_t bank_slack_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_room_s5 <= '0;
      header_room_s5 <= '0;
      data_limit_s5 <= '0;
      no_headers_s5 <= '0;
      bank_slack_s5 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cell_room_s5[cls] <= cell_slack_s4 + cell_own_s4[cls];
        header_room_s5[cls] <= min_count(
            desc_slack_s4 + desc_own_s4[cls], min_count(header_slack_s4, header_cap_s4[cls])
        );
        data_limit_s5[cls] <= max_count(min_count(cell_cap_s4[cls] <<< 2, COUNT_W'(DATA_STEP)), '0);
        no_headers_s5[cls] <= out_headers_s4[cls] == '0;
      end
      bank_slack_s5 <= bank_usable_s4 - pending_cells_s4;
    end
  end

  // stage 6: room within the bank limit, with and without the data credits
  // already held
  per_class_t room_s6;
  per_class_t room_less_data_s6;
  per_class_t header_step_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_s6 <= '0;
      room_less_data_s6 <= '0;
      header_step_s6 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        room_s6[cls] <= min_count(cell_room_s5[cls], bank_slack_s5);
        room_less_data_s6[cls] <= min_count(
            cell_room_s5[cls] - unlock_carry[5][cls], bank_slack_s5 - unlock_carry[5][cls]
        );
        header_step_s6[cls] <= min_count(header_room_s5[cls], COUNT_W'(HDR_STEP));
      end
    end
  end

  // stage 7: headers; one header lets at most one more tlp of up to
  // MAX_TLP_CELLS cells use the data credits already held
  per_class_t headers_s7;
  per_class_t room_less_data_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headers_s7 <= '0;
      room_less_data_s7 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        headers_s7[cls] <= max_count(
            min_count(
                max_count(
                    room_s6[cls] >>> TLP_CELLS_LOG2, room_less_data_s6[cls]
                ),
                header_step_s6[cls]
            ),
            '0
        );
      end
      room_less_data_s7 <= room_less_data_s6;
    end
  end

  // stage 8: worst-case cells of the headers, and the room they leave. Data
  // credits granted while the class holds no header and gets none cost
  // nothing, because the header that later uses them is charged for them.
  per_class_t headers_s8;
  per_class_t header_cost_s8;
  per_class_t header_cost_limit_s8;
  per_class_t room_after_headers_s8;
  logic [NUM_CLASSES-1:0] free_data_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headers_s8 <= '0;
      header_cost_s8 <= '0;
      header_cost_limit_s8 <= '0;
      room_after_headers_s8 <= '0;
      free_data_s8 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        logic free_data;
        free_data = no_headers_carry[7][cls] && headers_s7[cls] == '0;
        free_data_s8[cls] <= free_data;
        header_cost_s8[cls] <= free_data ? '0 : min_count(
            headers_s7[cls] <<< TLP_CELLS_LOG2, headers_s7[cls] + unlock_carry[7][cls]
        );
        header_cost_limit_s8[cls] <= min_count(
            (headers_s7[cls] <<< TLP_CELLS_LOG2) + data_limit_carry[7][cls],
            headers_s7[cls] + unlock_carry[7][cls] + data_limit_carry[7][cls]
        );
        // room less min(8h, h + unlock), with room less unlock taken from stage 6
        room_after_headers_s8[cls] <= max_count(
            room_carry[7][cls] - (headers_s7[cls] <<< TLP_CELLS_LOG2),
            room_less_data_s7[cls] - headers_s7[cls]
        );
      end
      headers_s8 <= headers_s7;
    end
  end

  // hand-off shift
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_headers_carry <= '0;
      out_data_cells_carry <= '0;
      unlock_carry <= '0;
      header_room_carry <= '0;
      data_limit_carry <= '0;
      room_carry <= '0;
      no_headers_carry <= '0;
      capped_carry <= '0;
    end else begin
      out_headers_carry <= {out_headers_carry[2:1], out_headers};
      out_data_cells_carry <= {out_data_cells_carry[2], out_data_cells_s1};
      unlock_carry <= {unlock_carry[6:5], unlock_s4};
      header_room_carry <= {header_room_carry[7:6], header_room_s5};
      data_limit_carry <= {data_limit_carry[7:6], data_limit_s5};
      room_carry <= {room_carry[7], room_s6};
      no_headers_carry <= {no_headers_carry[6], no_headers_s5};
      capped_carry <= {capped_carry[7:2], capped_s1};
    end
  end

  // stage 9: data; b data credits add at most b cells once a header is held.
  // The margin is the room left once the grant is taken.
  per_class_t header_grant_s9;
  per_class_t data_grant_s9;
  per_class_t cost_s9;
  per_class_t cell_margin_s9;
  per_class_t header_margin_s9;
  logic [NUM_CLASSES-1:0] wanted_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_grant_s9 <= '0;
      data_grant_s9 <= '0;
      cost_s9 <= '0;
      cell_margin_s9 <= '0;
      header_margin_s9 <= '0;
      wanted_s9 <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        count_t after;
        count_t limit;
        count_t data;
        after = room_after_headers_s8[cls];
        limit = data_limit_carry[8][cls];
        data  = free_data_s8[cls] ? limit : max_count(min_count(after, limit), '0);
        header_grant_s9[cls] <= headers_s8[cls];
        data_grant_s9[cls] <= data;
        // the header cost plus the data grant, with room less the header cost
        // clamped to the data limit, written without an add after the clamp
        cost_s9[cls] <= free_data_s8[cls] ? '0 : min_count(
            max_count(room_carry[8][cls], header_cost_s8[cls]), header_cost_limit_s8[cls]
        );
        cell_margin_s9[cls] <= free_data_s8[cls] ? room_carry[8][cls] : max_count(
            after - limit, min_count(after, '0)
        );
        header_margin_s9[cls] <= header_room_carry[8][cls] - headers_s8[cls];
        wanted_s9[cls] <= !capped_carry[8][cls] && (headers_s8[cls] != '0 || data != '0);
      end
    end
  end

  assign header_grant = header_grant_s9;
  assign data_grant = data_grant_s9;
  assign grant_cost = cost_s9;
  assign cell_margin = cell_margin_s9;
  assign header_margin = header_margin_s9;
  assign grant_wanted = wanted_s9;

endmodule

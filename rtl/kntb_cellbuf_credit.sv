module kntb_cellbuf_credit
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned WQ_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0][CELL_CNT_W-1:0] cfg_dest_cap,
    input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] cfg_cell_reserve,
    input logic [NUM_CLASSES-1:0][DESC_CNT_W-1:0] cfg_desc_reserve,
    input logic [CELL_CNT_W-1:0] cfg_split_pool,
    input logic enable,
    input logic restart,

    // header arrivals and cell writes
    input logic [NUM_SLOTS-1:0] arrival_valid,
    input kntb_class_e [NUM_SLOTS-1:0] arrival_class,
    input logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] arrival_data_credits,
    input logic [NUM_SLOTS-1:0] cell_write,

    // header ends; a queued one is charged to its class and destination
    input logic enq_fire,
    input logic enq_queued,
    input kntb_port_t enq_dest,
    input kntb_class_e enq_queue_class,
    input kntb_tlp_type_e enq_tlp_type,
    input logic [LEN_W-1:0] enq_length,
    input logic header_drop_fire,
    input logic [TLP_CELL_CNT_W-1:0] header_drop_cells,

    // descriptor frees
    input logic [FREE_SOURCES-1:0] release_valid,
    input logic [FREE_SOURCES-1:0] release_desc,
    input kntb_class_e [FREE_SOURCES-1:0] release_credit_class,
    input logic [FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] release_cells,
    input kntb_port_t [FREE_SOURCES-1:0] release_dest,
    input kntb_class_e [FREE_SOURCES-1:0] release_queue_class,

    input logic [NUM_BANKS-1:0][CELL_CNT_W-1:0] bank_free_count,

    output kntb_credit_inc_t [NUM_CLASSES-1:0] ntb_ctl_rx_credit,

    // accounting state for the checker
    output count_t committed_cells,
    output count_t committed_headers,
    output logic [COUNT_W-1:0] headers_in_flight,
    output logic pool_overcommitted
);

  localparam int unsigned TLP_CELLS_LOG2 = $clog2(MAX_TLP_CELLS);
  // registered stages between the accounting state and the grant candidates;
  // a grant reaches the accounting state one cycle after it is decided
  localparam int unsigned ROOM_STAGES = 9;
  localparam int unsigned WINDOW = ROOM_STAGES + 1;
  localparam int unsigned DEFAULT_CELL_RESERVE = 32;
  localparam int unsigned DEFAULT_DESC_RESERVE = 16;
  localparam int unsigned DEFAULT_DEST_CAP = 256;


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
  count_t desc_pool;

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
    // the split-read pool keeps a descriptor for each of its cells, because
    // every held completion brings at least one cell
    cell_pool = COUNT_W'(NUM_CELLS) - COUNT_W'(cfg_split_pool);
    desc_pool = COUNT_W'(NUM_DESCS) - COUNT_W'(SYNTH_DESCS) - COUNT_W'(cfg_split_pool);
  end

  // accounting
  count_t [NUM_CLASSES-1:0] flight_cells;
  count_t [NUM_CLASSES-1:0] flight_headers;
  count_t [NUM_CLASSES-1:0] queued_cells;
  count_t [NUM_CLASSES-1:0] queued_descs;
  count_t [NUM_CLASSES-1:0] out_headers;
  count_t [NUM_CLASSES-1:0] out_data;
  count_t owed_cells;
  count_t [NUM_PORTS-1:0] dest_cells;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] dest_queued;
  logic [1:0] ends_in_transit;
  kntb_credit_inc_t [NUM_CLASSES-1:0] grant;

  kntb_cellbuf_credit_account u_account (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arrival_valid       (arrival_valid),
      .arrival_class       (arrival_class),
      .arrival_data_credits(arrival_data_credits),
      .cell_write          (cell_write),
      .enq_fire            (enq_fire),
      .enq_queued          (enq_queued),
      .enq_dest            (enq_dest),
      .enq_queue_class     (enq_queue_class),
      .enq_tlp_type        (enq_tlp_type),
      .enq_length          (enq_length),
      .header_drop_fire    (header_drop_fire),
      .header_drop_cells   (header_drop_cells),
      .release_valid       (release_valid),
      .release_desc        (release_desc),
      .release_credit_class(release_credit_class),
      .release_cells       (release_cells),
      .release_dest        (release_dest),
      .release_queue_class (release_queue_class),
      .grant               (grant),
      .credit_restart      (restart),
      .flight_cells        (flight_cells),
      .flight_headers      (flight_headers),
      .queued_cells        (queued_cells),
      .queued_descs        (queued_descs),
      .out_headers         (out_headers),
      .out_data            (out_data),
      .owed_cells          (owed_cells),
      .dest_cells          (dest_cells),
      .dest_queued         (dest_queued),
      .ends_in_transit     (ends_in_transit)
  );

  // grant candidates
  count_t [NUM_CLASSES-1:0] header_grant;
  count_t [NUM_CLASSES-1:0] data_grant;
  count_t [NUM_CLASSES-1:0] grant_cost;
  count_t [NUM_CLASSES-1:0] cell_margin;
  count_t [NUM_CLASSES-1:0] header_margin;
  logic   [NUM_CLASSES-1:0] grant_wanted;

  kntb_cellbuf_credit_room #(
      .PORT    (PORT),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_room (
      .clk            (clk),
      .rst_n          (rst_n),
      .cell_reserve   (cell_reserve),
      .desc_reserve   (desc_reserve),
      .dest_cap       (dest_cap),
      .cell_pool      (cell_pool),
      .desc_pool      (desc_pool),
      .flight_cells   (flight_cells),
      .flight_headers (flight_headers),
      .queued_cells   (queued_cells),
      .queued_descs   (queued_descs),
      .out_headers    (out_headers),
      .out_data       (out_data),
      .owed_cells     (owed_cells),
      .dest_cells     (dest_cells),
      .dest_queued    (dest_queued),
      .bank_free_count(bank_free_count),
      .header_grant   (header_grant),
      .data_grant     (data_grant),
      .grant_cost     (grant_cost),
      .cell_margin    (cell_margin),
      .header_margin  (header_margin),
      .grant_wanted   (grant_wanted)
  );

  // decision
  kntb_cellbuf_credit_grant #(
      .WINDOW(WINDOW)
  ) u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .header_grant (header_grant),
      .data_grant   (data_grant),
      .grant_cost   (grant_cost),
      .cell_margin  (cell_margin),
      .header_margin(header_margin),
      .grant_wanted (grant_wanted),
      .grant        (grant),
      .grant_port   (ntb_ctl_rx_credit)
  );

  // checker view, with the grant of the last cycle counted as outstanding
  count_t [NUM_CLASSES-1:0] out_headers_all;
  count_t [NUM_CLASSES-1:0] out_data_all;
  count_t [NUM_CLASSES-1:0] out_worst_cells;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      out_headers_all[cls] = out_headers[cls] + COUNT_W'(grant[cls].hdr);
      out_data_all[cls] = out_data[cls] + COUNT_W'(grant[cls].data);
      out_worst_cells[cls] = min_count(
        min_count(
          out_headers_all[cls] + (out_data_all[cls] >>> 2), out_data_all[cls]
        ),
        out_headers_all[cls] <<< TLP_CELLS_LOG2
      );
    end
  end

  always_comb begin
    count_t cell_charge;
    count_t desc_charge;
    cell_charge = '0;
    desc_charge = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cell_charge = cell_charge + max_count(
          flight_cells[cls] + queued_cells[cls] + out_worst_cells[cls], cell_reserve[cls]);
      desc_charge = desc_charge + max_count(
          flight_headers[cls] + queued_descs[cls] + out_headers_all[cls], desc_reserve[cls]);
    end
    pool_overcommitted = cell_charge > cell_pool || desc_charge > desc_pool;
  end

  always_comb begin
    committed_cells   = owed_cells;
    committed_headers = '0;
    // headers enqueued in the last two cycles hold their descriptor already
    headers_in_flight = -COUNT_W'(ends_in_transit);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      committed_cells   = committed_cells + out_worst_cells[cls];
      committed_headers = committed_headers + out_headers_all[cls];
      headers_in_flight = headers_in_flight + flight_headers[cls];
    end
  end

endmodule

module kntb_cellbuf_credit_account
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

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
    // clear for the leading cells of a partial free, whose descriptor stays
    input logic [FREE_SOURCES-1:0] release_desc,
    input kntb_class_e [FREE_SOURCES-1:0] release_credit_class,
    input logic [FREE_SOURCES-1:0][TLP_CELL_CNT_W-1:0] release_cells,
    input kntb_port_t [FREE_SOURCES-1:0] release_dest,
    input kntb_class_e [FREE_SOURCES-1:0] release_queue_class,

    // credits granted, registered, and a restart of the link that voids the
    // credits outstanding
    input kntb_credit_inc_t [NUM_CLASSES-1:0] grant,
    input logic credit_restart,

    output count_t [NUM_CLASSES-1:0] flight_cells,
    output count_t [NUM_CLASSES-1:0] flight_headers,
    output count_t [NUM_CLASSES-1:0] queued_cells,
    output count_t [NUM_CLASSES-1:0] queued_descs,
    output count_t [NUM_CLASSES-1:0] out_headers,
    output count_t [NUM_CLASSES-1:0] out_data,
    output count_t owed_cells,
    output count_t [NUM_PORTS-1:0] dest_cells,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] dest_queued,

    // headers whose descriptor is taken but whose arrival charge is still held
    output logic [1:0] ends_in_transit
);

  localparam int unsigned HDR_FIFO_DEPTH = HDR_QUEUE_DEPTH;
  localparam int unsigned HDR_FIFO_W = $clog2(HDR_FIFO_DEPTH);

  typedef logic [TLP_CELL_CNT_W-1:0] cells_t;

  typedef struct packed {
    kntb_class_e tlp_class;
    cells_t cells;
  } header_charge_t;

  // A malformed tlp writes only its first cells, so its charge stops there to keep the cells owed
  // in step with the writes.
  function automatic cells_t charge_cells(input logic [TLP_DATA_CREDIT_W-1:0] credits);
    logic [TLP_DATA_CREDIT_W-1:0] cells;
    cells = (credits + TLP_DATA_CREDIT_W'(3)) >> 2;
    return (cells > TLP_DATA_CREDIT_W'(MAX_TLP_CELLS)) ? cells_t'(MAX_TLP_CELLS) : cells_t'(cells);
  endfunction

  // arrivals and header ends are registered once; the ends stay behind the
  // arrivals because both take the same delay
  logic [NUM_SLOTS-1:0] arrival_valid_q;
  kntb_class_e [NUM_SLOTS-1:0] arrival_class_q;
  logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] arrival_credits_q;
  cells_t [NUM_SLOTS-1:0] arrival_cells_q;
  logic enq_fire_q;
  logic enq_queued_q;
  kntb_port_t enq_dest_q;
  kntb_class_e enq_queue_class_q;
  kntb_class_e enq_credit_class_q;
  cells_t enq_cells_q;
  logic header_drop_fire_q;
  cells_t header_drop_cells_q;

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
      enq_queued_q <= enq_queued;
      enq_dest_q <= enq_dest;
      enq_queue_class_q <= enq_queue_class;
      enq_credit_class_q <= tlp_class(enq_tlp_type);
      enq_cells_q <= tlp_has_data(enq_tlp_type) ? charge_cells(data_credits(enq_length)) : '0;
    end
    if (header_drop_fire) begin
      header_drop_cells_q <= header_drop_cells;
    end
  end

  // arrival charges in arrival order, read when the header ends and released
  // one cycle later, together with the queue charge of an enqueue
  header_charge_t charge_fifo_q[HDR_FIFO_DEPTH];
  logic [HDR_FIFO_W-1:0] charge_head_q;
  logic [HDR_FIFO_W-1:0] charge_tail_q;
  logic [1:0] charge_pop_count;
  logic [1:0] charge_release_valid_q;
  header_charge_t [1:0] charge_release_q;

  assign charge_pop_count = 2'(enq_fire_q) + 2'(header_drop_fire_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_head_q <= '0;
      charge_tail_q <= '0;
      charge_release_valid_q <= '0;
    end else begin
      charge_head_q <= charge_head_q + HDR_FIFO_W'(charge_pop_count);
      charge_tail_q <= charge_tail_q + HDR_FIFO_W'(2'(arrival_valid_q[0]) + 2'(arrival_valid_q[1]));
      charge_release_valid_q <= {charge_pop_count == 2'd2, charge_pop_count != 2'd0};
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
    charge_release_q[0] <= charge_fifo_q[charge_head_q];
    charge_release_q[1] <= charge_fifo_q[charge_head_q+HDR_FIFO_W'(1)];
  end

  // A tlp cut by the fence was charged at arrival for cells it never wrote. Its drop carries the
  // cells it has, and the rest go back to the cells owed as the charge is released. Only one
  // header ends per cycle, so a drop ending alone owns the head of the charges.
  logic owed_return_valid_q;
  cells_t owed_return_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_return_valid_q <= 1'b0;
    end else begin
      owed_return_valid_q <= header_drop_fire_q && !enq_fire_q;
    end
  end

  always_ff @(posedge clk) begin
    if (header_drop_fire_q) begin
      owed_return_q <= (charge_fifo_q[charge_head_q].cells > header_drop_cells_q)
          ? charge_fifo_q[charge_head_q].cells - header_drop_cells_q : '0;
    end
  end

  logic enq_fire_release_q;
  logic enq_queued_release_q;
  kntb_class_e enq_credit_class_release_q;
  cells_t enq_cells_release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_fire_release_q <= 1'b0;
    end else begin
      enq_fire_release_q <= enq_fire_q;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_fire_q) begin
      enq_queued_release_q <= enq_queued_q;
      enq_credit_class_release_q <= enq_credit_class_q;
      enq_cells_release_q <= enq_cells_q;
    end
  end

  assign ends_in_transit = 2'(enq_fire_q) + 2'(enq_fire_release_q);

  // counters
  count_t [NUM_CLASSES-1:0] flight_cells_q;
  count_t [NUM_CLASSES-1:0] flight_headers_q;
  count_t [NUM_CLASSES-1:0] queued_cells_q;
  count_t [NUM_CLASSES-1:0] queued_descs_q;
  count_t [NUM_CLASSES-1:0] out_headers_q;
  count_t [NUM_CLASSES-1:0] out_data_q;
  count_t owed_cells_q;
  count_t [NUM_PORTS-1:0] dest_cells_q;
  count_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] dest_descs_q;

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
      if (owed_return_valid_q) begin
        owed = owed - COUNT_W'(owed_return_q);
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        owed = owed - COUNT_W'(cell_write[slot]);
        if (arrival_valid_q[slot]) begin
          owed = owed + COUNT_W'(arrival_cells_q[slot]);
        end
      end
      owed_cells_q <= owed;

      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        count_t flight_cells_next;
        count_t flight_headers_next;
        count_t queued_cells_next;
        count_t queued_descs_next;
        count_t out_headers_next;
        count_t out_data_next;
        flight_cells_next = flight_cells_q[cls];
        flight_headers_next = flight_headers_q[cls];
        queued_cells_next = queued_cells_q[cls];
        queued_descs_next = queued_descs_q[cls];
        out_headers_next = out_headers_q[cls] + COUNT_W'(grant[cls].hdr);
        out_data_next = out_data_q[cls] + COUNT_W'(grant[cls].data);
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (arrival_valid_q[slot] && arrival_class_q[slot] == kntb_class_e'(cls)) begin
            flight_cells_next = flight_cells_next + COUNT_W'(arrival_cells_q[slot]);
            flight_headers_next = flight_headers_next + COUNT_W'(1);
            out_headers_next = out_headers_next - COUNT_W'(1);
            out_data_next = out_data_next - COUNT_W'(arrival_credits_q[slot]);
          end
        end
        for (int pop = 0; pop < 2; pop++) begin
          if (charge_release_valid_q[pop] && charge_release_q[pop].tlp_class == kntb_class_e'(cls))
          begin
            flight_cells_next   = flight_cells_next - COUNT_W'(charge_release_q[pop].cells);
            flight_headers_next = flight_headers_next - COUNT_W'(1);
          end
        end
        if (enq_fire_release_q && enq_queued_release_q
            && enq_credit_class_release_q == kntb_class_e'(cls)) begin
          queued_cells_next = queued_cells_next + COUNT_W'(enq_cells_release_q);
          queued_descs_next = queued_descs_next + COUNT_W'(1);
        end
        for (int source = 0; source < FREE_SOURCES; source++) begin
          if (release_valid[source] && release_credit_class[source] == kntb_class_e'(cls)) begin
            queued_cells_next = queued_cells_next - COUNT_W'(release_cells[source]);
            queued_descs_next = queued_descs_next - COUNT_W'(release_desc[source]);
          end
        end
        if (credit_restart) begin
          out_headers_next = '0;
          out_data_next = '0;
        end
        flight_cells_q[cls] <= flight_cells_next;
        flight_headers_q[cls] <= flight_headers_next;
        queued_cells_q[cls] <= queued_cells_next;
        queued_descs_q[cls] <= queued_descs_next;
        out_headers_q[cls] <= out_headers_next;
        out_data_q[cls] <= out_data_next;
      end

      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        count_t dest_cells_next;
        dest_cells_next = dest_cells_q[dest];
        if (enq_fire_q && enq_queued_q && enq_dest_q == kntb_port_t'(dest)) begin
          dest_cells_next = dest_cells_next + COUNT_W'(enq_cells_q);
        end
        for (int source = 0; source < FREE_SOURCES; source++) begin
          if (release_valid[source] && release_dest[source] == kntb_port_t'(dest)) begin
            dest_cells_next = dest_cells_next - COUNT_W'(release_cells[source]);
          end
        end
        dest_cells_q[dest] <= dest_cells_next;
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          count_t dest_descs_next;
          dest_descs_next = dest_descs_q[dest][cls];
          if (enq_fire_q && enq_queued_q && enq_dest_q == kntb_port_t'(dest)
              && enq_queue_class_q == kntb_class_e'(cls)) begin
            dest_descs_next = dest_descs_next + COUNT_W'(1);
          end
          for (int source = 0; source < FREE_SOURCES; source++) begin
            if (release_valid[source] && release_desc[source] && release_dest[source] == kntb_port_t'(dest)
                && release_queue_class[source] == kntb_class_e'(cls)) begin
              dest_descs_next = dest_descs_next - COUNT_W'(1);
            end
          end
          dest_descs_q[dest][cls] <= dest_descs_next;
        end
      end
    end
  end

  always_comb begin
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        dest_queued[dest][cls] = dest_descs_q[dest][cls] != '0;
      end
    end
  end

  assign flight_cells = flight_cells_q;
  assign flight_headers = flight_headers_q;
  assign queued_cells = queued_cells_q;
  assign queued_descs = queued_descs_q;
  assign out_headers = out_headers_q;
  assign out_data = out_data_q;
  assign owed_cells = owed_cells_q;
  assign dest_cells = dest_cells_q;

endmodule

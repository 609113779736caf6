module kntb_ingress_rx
  import kntb_pkg::*;
  import kntb_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // controller receive
    input logic ctl_ntb_rx_valid,
    input kntb_beat_t ctl_ntb_rx_data,
    input logic [NUM_SLOTS-1:0] ctl_ntb_rx_sop,
    input kntb_tlp_hdr_t [NUM_SLOTS-1:0] ctl_ntb_rx_hdr,
    input kntb_bar_hit_t [NUM_SLOTS-1:0] ctl_ntb_rx_bar_hit,

    // containment fence, already registered
    input logic ctn_rx_fenced,

    // cell buffer
    input kntb_cell_ptr_t [NUM_SLOTS-1:0] cbuf_ing_cell_alloc_ptr,
    output logic [NUM_SLOTS-1:0] ing_cbuf_cell_wr_valid,
    output kntb_beat_t [NUM_SLOTS-1:0] ing_cbuf_cell_wr_data,
    output logic [NUM_SLOTS-1:0] ing_cbuf_arrival_valid,
    output kntb_class_e [NUM_SLOTS-1:0] ing_cbuf_arrival_class,
    output logic [NUM_SLOTS-1:0][TLP_DATA_CREDIT_W-1:0] ing_cbuf_arrival_data_credits,

    // completed tlps, slot 0 first
    output logic [NUM_SLOTS-1:0] rx_hq_push_valid,
    output kntb_hq_entry_t [NUM_SLOTS-1:0] rx_hq_push_entry,

    // no tlp in the stage and none on its way into it
    output logic rx_idle
);

  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned CELL_IDX_W = TLP_CELL_CNT_W;
  localparam int unsigned CELL_W_IDX = $clog2(MAX_TLP_CELLS);

  typedef enum logic [1:0] {
    FIRST_NONE,
    FIRST_CONTINUED,
    FIRST_STARTED
  } kntb_rx_first_e;

  // tlps of one beat after alignment: the first one occupies byte 0, the
  // second one starts at byte 32
  typedef struct packed {
    kntb_rx_first_e first_kind;
    logic [1:0] first_cells;
    logic first_ends;
    logic discard;
    logic second_valid;
    logic second_cells;
    logic second_ends;
  } kntb_rx_plan_t;

  logic rx_accept;
  logic rx_valid_a;
  logic fenced_a;
  kntb_beat_t rx_data_a;
  logic [NUM_SLOTS-1:0] rx_sop_a;
  kntb_tlp_hdr_t [NUM_SLOTS-1:0] rx_hdr_a;
  kntb_bar_hit_t [NUM_SLOTS-1:0] rx_bar_hit_a;

  logic open_active_a;
  logic open_shifted_a;
  logic [PAYLOAD_BYTES_W-1:0] open_remaining_a;
  logic [CELL_IDX_W-1:0] open_cells_a;
  logic [HALF_W-1:0] open_held_a;

  logic open_active_next;
  logic open_shifted_next;
  logic [PAYLOAD_BYTES_W-1:0] open_remaining_next;
  logic [CELL_IDX_W-1:0] open_cells_next;
  logic open_held_load;

  kntb_rx_plan_t plan_a;
  logic [NUM_SLOTS-1:0] cell_valid_a;
  kntb_beat_t [NUM_SLOTS-1:0] cell_data_a;
  kntb_hq_entry_t [NUM_SLOTS-1:0] start_entry_a;

  kntb_rx_plan_t plan_b;
  logic [NUM_SLOTS-1:0] cell_valid_b;
  kntb_beat_t [NUM_SLOTS-1:0] cell_data_b;
  kntb_hq_entry_t [NUM_SLOTS-1:0] start_entry_b;
  kntb_hq_entry_t open_entry_b;
  kntb_hq_entry_t first_entry_b;
  kntb_hq_entry_t second_entry_b;

  // beats that arrive while the port is fenced are ignored
  assign rx_accept = ctl_ntb_rx_valid && !ctn_rx_fenced;

  // arrival report
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      ing_cbuf_arrival_valid[slot] = rx_accept && ctl_ntb_rx_sop[slot];
      ing_cbuf_arrival_class[slot] = tlp_class(ctl_ntb_rx_hdr[slot].tlp_type);
      ing_cbuf_arrival_data_credits[slot] = tlp_has_data(ctl_ntb_rx_hdr[slot].tlp_type) ?
          data_credits(ctl_ntb_rx_hdr[slot].length) : '0;
    end
  end

  // input registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_a <= 1'b0;
      rx_sop_a   <= '0;
      fenced_a   <= 1'b0;
    end else begin
      rx_valid_a <= rx_accept;
      rx_sop_a   <= rx_accept ? ctl_ntb_rx_sop : '0;
      fenced_a   <= ctn_rx_fenced;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_accept) begin
      rx_data_a <= ctl_ntb_rx_data;
      rx_hdr_a <= ctl_ntb_rx_hdr;
      rx_bar_hit_a <= ctl_ntb_rx_bar_hit;
    end
  end

  // alignment
  always_comb begin
    logic [PAYLOAD_BYTES_W-1:0] first_bytes;
    logic [PAYLOAD_BYTES_W-1:0] second_bytes;
    logic first_ends_low;
    logic [1:0] first_cells;

    plan_a = '0;
    cell_valid_a = '0;
    cell_data_a[0] = rx_data_a;
    cell_data_a[1] = {{HALF_W{1'b0}}, rx_data_a[DATA_W-1:HALF_W]};
    open_active_next = open_active_a;
    open_shifted_next = open_shifted_a;
    open_remaining_next = open_remaining_a;
    open_cells_next = open_cells_a;
    open_held_load = 1'b0;
    first_ends_low = 1'b1;
    first_cells = 2'd0;
    first_bytes = payload_bytes(rx_hdr_a[0].tlp_type, rx_hdr_a[0].length);
    second_bytes = payload_bytes(rx_hdr_a[1].tlp_type, rx_hdr_a[1].length);

    if (rx_valid_a && open_active_a) begin
      plan_a.first_kind = FIRST_CONTINUED;
      plan_a.first_ends = open_remaining_a <= PAYLOAD_BYTES_W'(BEAT_BYTES);
      first_ends_low = open_remaining_a <= PAYLOAD_BYTES_W'(SLOT_BYTES);
      first_cells = 2'd1;
      if (open_shifted_a) begin
        cell_data_a[0] = {rx_data_a[HALF_W-1:0], open_held_a};
        if (!first_ends_low && plan_a.first_ends) begin
          first_cells = 2'd2;
        end
        open_held_load = !plan_a.first_ends;
      end
      open_remaining_next = open_remaining_a - PAYLOAD_BYTES_W'(BEAT_BYTES);
      open_active_next = !plan_a.first_ends;
    end else if (rx_valid_a && rx_sop_a[0]) begin
      plan_a.first_kind = FIRST_STARTED;
      plan_a.first_ends = first_bytes <= PAYLOAD_BYTES_W'(BEAT_BYTES);
      first_ends_low = first_bytes <= PAYLOAD_BYTES_W'(SLOT_BYTES);
      first_cells = (first_bytes != '0) ? 2'd1 : 2'd0;
      open_active_next = !plan_a.first_ends;
      open_shifted_next = 1'b0;
      open_remaining_next = first_bytes - PAYLOAD_BYTES_W'(BEAT_BYTES);
      open_cells_next = '0;
    end else if (fenced_a && open_active_a) begin
      // the fence closes a partly received tlp with the cells it has, for the lookup to drop
      plan_a.first_kind = FIRST_CONTINUED;
      plan_a.first_ends = 1'b1;
      plan_a.discard = 1'b1;
      open_active_next = 1'b0;
    end

    // cells past the largest payload are discarded, the tlp is then malformed
    for (int index = 0; index < 2; index++) begin
      if (2'(index) < first_cells) begin
        if ((plan_a.first_kind == FIRST_CONTINUED ? open_cells_a : '0) + CELL_IDX_W'(index) <
            CELL_IDX_W'(MAX_TLP_CELLS)) begin
          plan_a.first_cells = plan_a.first_cells + 2'd1;
        end
      end
    end
    if (plan_a.first_kind != FIRST_NONE) begin
      open_cells_next = (plan_a.first_kind == FIRST_CONTINUED ? open_cells_a : '0) +
          CELL_IDX_W'(plan_a.first_cells);
    end

    if (rx_valid_a && rx_sop_a[1]) begin
      plan_a.second_valid = 1'b1;
      plan_a.second_ends  = second_bytes <= PAYLOAD_BYTES_W'(SLOT_BYTES);
      plan_a.second_cells = (second_bytes != '0) && plan_a.second_ends;
      if (!plan_a.second_ends) begin
        open_active_next = 1'b1;
        open_shifted_next = 1'b1;
        open_remaining_next = second_bytes - PAYLOAD_BYTES_W'(SLOT_BYTES);
        open_cells_next = '0;
        open_held_load = 1'b1;
      end
      if (plan_a.second_cells && plan_a.first_cells == 2'd0) begin
        cell_data_a[0] = cell_data_a[1];
      end
    end

    cell_valid_a[0] = (plan_a.first_cells != 2'd0) || plan_a.second_cells;
    cell_valid_a[1] = (plan_a.first_cells == 2'd2) ||
        (plan_a.first_cells == 2'd1 && plan_a.second_cells);

    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      start_entry_a[slot] = '0;
      start_entry_a[slot].hdr = rx_hdr_a[slot];
      start_entry_a[slot].bar_hit = rx_bar_hit_a[slot];
      start_entry_a[slot].malformed = (slot == 0 ? first_bytes : second_bytes) >
          PAYLOAD_BYTES_W'(MAX_PAYLOAD_BYTES);
      start_entry_a[slot].first_data = rx_data_a[slot*HALF_W+:64];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_active_a <= 1'b0;
      open_shifted_a <= 1'b0;
      open_remaining_a <= '0;
      open_cells_a <= '0;
      plan_b <= '0;
      cell_valid_b <= '0;
    end else begin
      open_active_a <= open_active_next;
      open_shifted_a <= open_shifted_next;
      open_remaining_a <= open_remaining_next;
      open_cells_a <= open_cells_next;
      plan_b <= plan_a;
      cell_valid_b <= cell_valid_a;
    end
  end

  always_ff @(posedge clk) begin
    if (open_held_load) begin
      open_held_a <= rx_data_a[DATA_W-1:HALF_W];
    end
  end

  always_ff @(posedge clk) begin
    if (cell_valid_a[0]) begin
      cell_data_b[0] <= cell_data_a[0];
    end
    if (cell_valid_a[1]) begin
      cell_data_b[1] <= cell_data_a[1];
    end
    if (plan_a.first_kind == FIRST_STARTED) begin
      start_entry_b[0] <= start_entry_a[0];
    end
    if (plan_a.second_valid) begin
      start_entry_b[1] <= start_entry_a[1];
    end
  end

  assign rx_idle = !rx_accept && !rx_valid_a && !open_active_a && (rx_hq_push_valid == '0);

  // cell writes and cell lists
  assign ing_cbuf_cell_wr_valid = cell_valid_b;
  assign ing_cbuf_cell_wr_data  = cell_data_b;

  always_comb begin
    first_entry_b = (plan_b.first_kind == FIRST_CONTINUED) ? open_entry_b : start_entry_b[0];
    first_entry_b.discard = plan_b.discard;
    for (int index = 0; index < 2; index++) begin
      if (2'(index) < plan_b.first_cells) begin
        first_entry_b.cells[first_entry_b.num_cells[CELL_W_IDX-1:0]] = cbuf_ing_cell_alloc_ptr[index];
        first_entry_b.num_cells = first_entry_b.num_cells + 1'b1;
      end
    end

    second_entry_b = start_entry_b[1];
    if (plan_b.second_cells) begin
      second_entry_b.cells[0]  = cbuf_ing_cell_alloc_ptr[plan_b.first_cells[0]];
      second_entry_b.num_cells = TLP_CELL_CNT_W'(1);
    end

    rx_hq_push_valid = '0;
    rx_hq_push_entry[0] = first_entry_b;
    rx_hq_push_entry[1] = second_entry_b;
    if (plan_b.first_kind != FIRST_NONE && plan_b.first_ends) begin
      rx_hq_push_valid[0] = 1'b1;
      rx_hq_push_valid[1] = plan_b.second_valid && plan_b.second_ends;
    end else if (plan_b.second_valid && plan_b.second_ends) begin
      rx_hq_push_valid[0] = 1'b1;
      rx_hq_push_entry[0] = second_entry_b;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_b.second_valid && !plan_b.second_ends) begin
      open_entry_b <= second_entry_b;
    end else if (plan_b.first_kind != FIRST_NONE && !plan_b.first_ends) begin
      open_entry_b <= first_entry_b;
    end
  end

endmodule

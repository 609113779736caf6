module kntb_ingress_hdrq
  import kntb_pkg::*;
  import kntb_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completed tlps, slot 0 first
    input logic [NUM_SLOTS-1:0] rx_hq_push_valid,
    input kntb_hq_entry_t [NUM_SLOTS-1:0] rx_hq_push_entry,

    // head entry, held until advanced
    output logic hq_lookup_valid,
    output kntb_hq_entry_t hq_lookup_entry,
    input logic lookup_hq_advance,

    output logic [HQ_IDX_W:0] hq_occupancy
);

  logic [HQ_IDX_W:0] write_ptr;
  logic [HQ_IDX_W:0] read_ptr;
  logic [HQ_IDX_W-1:0] head_idx;
  logic head_valid;
  logic head_load;
  logic [HQ_IDX_W:0] unread_count;

  logic [HQ_BANKS-1:0] bank_wr_en;
  logic [HQ_BANKS-1:0][HQ_IDX_W-2:0] bank_wr_addr;
  logic [HQ_BANKS-1:0][HQ_ENTRY_W-1:0] bank_wr_data;
  logic [HQ_BANKS-1:0] bank_rd_en;
  logic [HQ_BANKS-1:0][HQ_IDX_W-2:0] bank_rd_addr;
  logic [HQ_BANKS-1:0][HQ_ENTRY_W-1:0] bank_rd_data;
  logic [HQ_IDX_W-1:0] read_idx;
  logic read_en;

  assign unread_count = write_ptr - read_ptr;
  assign head_load = (unread_count != '0) && (!head_valid || lookup_hq_advance);
  assign hq_occupancy = unread_count + (HQ_IDX_W + 1)'(head_valid);

  // writes: two pushes always land in different banks
  always_comb begin
    logic [HQ_IDX_W-1:0] second_idx;
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    second_idx   = write_ptr[HQ_IDX_W-1:0] + 1'b1;
    if (rx_hq_push_valid[0]) begin
      bank_wr_en[write_ptr[0]]   = 1'b1;
      bank_wr_addr[write_ptr[0]] = write_ptr[HQ_IDX_W-1:1];
      bank_wr_data[write_ptr[0]] = rx_hq_push_entry[0];
    end
    if (rx_hq_push_valid[1]) begin
      bank_wr_en[second_idx[0]]   = 1'b1;
      bank_wr_addr[second_idx[0]] = second_idx[HQ_IDX_W-1:1];
      bank_wr_data[second_idx[0]] = rx_hq_push_entry[1];
    end
  end

  // the head is read again every cycle it is held, so the ram output needs no hold register
  always_comb begin
    read_idx = head_load ? read_ptr[HQ_IDX_W-1:0] : head_idx;
    read_en = head_load || (head_valid && !lookup_hq_advance);
    bank_rd_en = '0;
    bank_rd_addr = '0;
    bank_rd_en[read_idx[0]] = read_en;
    bank_rd_addr[read_idx[0]] = read_idx[HQ_IDX_W-1:1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      head_idx   <= '0;
      head_valid <= 1'b0;
    end else begin
      write_ptr <= write_ptr + (HQ_IDX_W + 1)'(rx_hq_push_valid[0]) +
          (HQ_IDX_W + 1)'(rx_hq_push_valid[1]);
      if (head_load) begin
        read_ptr <= read_ptr + 1'b1;
        head_idx <= read_ptr[HQ_IDX_W-1:0];
      end
      if (head_load) begin
        head_valid <= 1'b1;
      end else if (lookup_hq_advance) begin
        head_valid <= 1'b0;
      end
    end
  end

  for (genvar bank = 0; bank < HQ_BANKS; bank++) begin : g_bank
    kntb_ram_1r1w #(
        .DEPTH(HQ_BANK_DEPTH),
        .WIDTH(HQ_ENTRY_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (bank_rd_en[bank]),
        .rd_addr(bank_rd_addr[bank]),
        .rd_data(bank_rd_data[bank]),
        .wr_en  (bank_wr_en[bank]),
        .wr_addr(bank_wr_addr[bank]),
        .wr_data(bank_wr_data[bank])
    );
  end : g_bank

  assign hq_lookup_valid = head_valid;
  assign hq_lookup_entry = bank_rd_data[head_idx[0]];

endmodule

module kntb_ingress_order
  import kntb_pkg::*;
  import kntb_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tlp toward a peer leaving the lookup
    input logic lookup_order_valid,
    input kntb_port_t lookup_order_dest,
    input logic lookup_order_posted,
    input logic lookup_order_use_id,
    input logic [ID_W-1:0] lookup_order_id,
    output kntb_seq_t order_lookup_stamp,

    // posted write accepted by the cell buffer
    input logic lookup_order_enq_posted,
    input kntb_port_t lookup_order_enq_dest,
    output kntb_seq_t [NUM_PORTS-1:0] ing_egr_posted_enq_seq
);

  typedef struct packed {
    logic valid;
    logic [ID_W-1:0] id;
    kntb_seq_t seq;
  } kntb_ido_entry_t;

  localparam int unsigned IDO_W = $clog2(IDO_TABLE_ENTRIES);

  kntb_seq_t [NUM_PORTS-1:0] assigned_seq;
  kntb_seq_t [NUM_PORTS-1:0] enqueued_seq;
  kntb_ido_entry_t [NUM_PORTS-1:0][IDO_TABLE_ENTRIES-1:0] ido_table;
  kntb_seq_t [NUM_PORTS-1:0] ido_floor;
  logic [NUM_PORTS-1:0][IDO_W-1:0] ido_victim;

  logic [IDO_TABLE_ENTRIES-1:0] id_hit;
  kntb_seq_t id_hit_seq;
  kntb_seq_t next_seq;

  // table search
  always_comb begin
    id_hit_seq = ido_floor[lookup_order_dest];
    for (int entry = 0; entry < IDO_TABLE_ENTRIES; entry++) begin
      id_hit[entry] = ido_table[lookup_order_dest][entry].valid &&
          (ido_table[lookup_order_dest][entry].id == lookup_order_id);
      if (id_hit[entry]) begin
        id_hit_seq = ido_table[lookup_order_dest][entry].seq;
      end
    end
    next_seq = assigned_seq[lookup_order_dest] + 1'b1;
    if (lookup_order_posted) begin
      order_lookup_stamp = next_seq;
    end else if (lookup_order_use_id) begin
      order_lookup_stamp = id_hit_seq;
    end else begin
      order_lookup_stamp = assigned_seq[lookup_order_dest];
    end
  end

  // counter and table update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assigned_seq <= '0;
      enqueued_seq <= '0;
      ido_table <= '0;
      ido_floor <= '0;
      ido_victim <= '0;
    end else begin
      if (lookup_order_valid && lookup_order_posted) begin
        assigned_seq[lookup_order_dest] <= next_seq;
        if (|id_hit) begin
          for (int entry = 0; entry < IDO_TABLE_ENTRIES; entry++) begin
            if (id_hit[entry]) begin
              ido_table[lookup_order_dest][entry].seq <= next_seq;
            end
          end
        end else begin
          ido_table[lookup_order_dest][ido_victim[lookup_order_dest]] <= '{
              valid: 1'b1,
              id: lookup_order_id,
              seq: next_seq
          };
          ido_victim[lookup_order_dest] <= ido_victim[lookup_order_dest] + 1'b1;
          if (ido_table[lookup_order_dest][ido_victim[lookup_order_dest]].valid) begin
            ido_floor[lookup_order_dest] <= assigned_seq[lookup_order_dest];
          end
        end
      end
      if (lookup_order_enq_posted) begin
        enqueued_seq[lookup_order_enq_dest] <= enqueued_seq[lookup_order_enq_dest] + 1'b1;
      end
    end
  end

  assign ing_egr_posted_enq_seq = enqueued_seq;

endmodule

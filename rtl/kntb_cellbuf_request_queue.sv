module kntb_cellbuf_request_queue #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // from the client, registered here
    input logic request_valid,
    input logic [WIDTH-1:0] request_data,

    // oldest request, taken by the arbiter
    output logic head_valid,
    output logic [WIDTH-1:0] head_data,
    input logic head_take,

    // one slot given back per request taken
    output logic slot_credit,

    output logic [COUNT_W-1:0] held_count
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic input_valid_q;
  logic [WIDTH-1:0] input_data_q;

  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [INDEX_W-1:0] read_index_q;
  logic [INDEX_W-1:0] write_index_q;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] stored_next;
  logic stored_empty_q;
  logic push;
  logic pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_valid_q <= 1'b0;
    end else begin
      input_valid_q <= request_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid) begin
      input_data_q <= request_data;
    end
  end

  // the input register is the head while nothing is stored, so a request can
  // be taken in the cycle after it arrives. It is stored in every case, and a
  // take of it moves the read index past it, so the entry write does not wait
  // for the arbiter.
  assign head_valid = !stored_empty_q || input_valid_q;
  assign head_data = stored_empty_q ? input_data_q : entry_q[read_index_q];
  assign push = input_valid_q;
  assign pop = head_take;

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(DEPTH - 1)) ? '0 : index + INDEX_W'(1);
  endfunction

  assign stored_next = stored_q + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
      write_index_q <= '0;
      stored_q <= '0;
      stored_empty_q <= 1'b1;
      slot_credit <= 1'b0;
    end else begin
      if (push) begin
        write_index_q <= next_index(write_index_q);
      end
      if (pop) begin
        read_index_q <= next_index(read_index_q);
      end
      stored_q <= stored_next;
      stored_empty_q <= stored_next == '0;
      slot_credit <= head_take;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_index_q] <= input_data_q;
    end
  end

  assign held_count = stored_q + COUNT_W'(input_valid_q);

endmodule

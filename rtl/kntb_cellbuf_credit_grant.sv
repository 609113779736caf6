module kntb_cellbuf_credit_grant
  import kntb_pkg::*;
  import kntb_cellbuf_pkg::*;
#(
    parameter int unsigned WINDOW = 10
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // grant candidates of every class
    input count_t [NUM_CLASSES-1:0] header_grant,
    input count_t [NUM_CLASSES-1:0] data_grant,
    input count_t [NUM_CLASSES-1:0] grant_cost,
    input count_t [NUM_CLASSES-1:0] cell_margin,
    input count_t [NUM_CLASSES-1:0] header_margin,
    input logic   [NUM_CLASSES-1:0] grant_wanted,

    output kntb_credit_inc_t [NUM_CLASSES-1:0] grant
);

  localparam int unsigned HOLD_W = $clog2(WINDOW + 1);


  // grants of the last WINDOW decisions, which the candidates have not seen.
  // Reserves are not split out of the window, so a grant of one class briefly
  // holds back the others even when it fits in its own reserve.
  count_t [WINDOW-1:0] window_cells_q;
  count_t [WINDOW-1:0] window_headers_q;
  count_t window_cells_sum_q;
  count_t window_headers_sum_q;
  // the sums less their oldest entry
  count_t window_cells_kept_q;
  count_t window_headers_kept_q;
  logic [NUM_CLASSES-1:0][HOLD_W-1:0] hold_q;

  // the next window sums for every outcome, ahead of the decision
  count_t cells_kept_next;
  count_t headers_kept_next;
  count_t [NUM_CLASSES-1:0] cells_next;
  count_t [NUM_CLASSES-1:0] headers_next;
  count_t [NUM_CLASSES-1:0] cells_kept_grant;
  count_t [NUM_CLASSES-1:0] headers_kept_grant;

  always_comb begin
    cells_kept_next   = window_cells_kept_q - window_cells_q[WINDOW-2];
    headers_kept_next = window_headers_kept_q - window_headers_q[WINDOW-2];
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cells_next[cls] = window_cells_kept_q + grant_cost[cls];
      headers_next[cls] = window_headers_kept_q + header_grant[cls];
      cells_kept_grant[cls] = cells_kept_next + grant_cost[cls];
      headers_kept_grant[cls] = headers_kept_next + header_grant[cls];
    end
  end

  // class choice, round robin over the classes that fit
  logic [NUM_CLASSES-1:0] class_fits;
  logic [1:0] next_class_q;
  logic grant_found;
  kntb_class_e grant_class;
  kntb_credit_inc_t [NUM_CLASSES-1:0] grant_next;
  count_t cells_sum_next;
  count_t headers_sum_next;
  count_t cells_kept_sum_next;
  count_t headers_kept_sum_next;
  count_t cells_entry;
  count_t headers_entry;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_fits[cls] = grant_wanted[cls] && hold_q[cls] == '0
          && window_cells_sum_q <= cell_margin[cls]
          && window_headers_sum_q <= header_margin[cls];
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
    grant_next = '0;
    cells_sum_next = window_cells_kept_q;
    headers_sum_next = window_headers_kept_q;
    cells_kept_sum_next = cells_kept_next;
    headers_kept_sum_next = headers_kept_next;
    cells_entry = '0;
    headers_entry = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (grant_found && grant_class == kntb_class_e'(cls)) begin
        grant_next[cls].hdr = HDR_CREDIT_INC_W'(header_grant[cls]);
        grant_next[cls].data = DATA_CREDIT_INC_W'(data_grant[cls]);
        cells_sum_next = cells_next[cls];
        headers_sum_next = headers_next[cls];
        cells_kept_sum_next = cells_kept_grant[cls];
        headers_kept_sum_next = headers_kept_grant[cls];
        cells_entry = grant_cost[cls];
        headers_entry = header_grant[cls];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_class_q <= '0;
      grant <= '0;
      window_cells_q <= '0;
      window_headers_q <= '0;
      window_cells_sum_q <= '0;
      window_headers_sum_q <= '0;
      window_cells_kept_q <= '0;
      window_headers_kept_q <= '0;
      hold_q <= '0;
    end else begin
      grant <= grant_next;
      window_cells_q <= {window_cells_q[WINDOW-2:0], cells_entry};
      window_headers_q <= {window_headers_q[WINDOW-2:0], headers_entry};
      window_cells_sum_q <= cells_sum_next;
      window_headers_sum_q <= headers_sum_next;
      window_cells_kept_q <= cells_kept_sum_next;
      window_headers_kept_q <= headers_kept_sum_next;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (grant_found && grant_class == kntb_class_e'(cls)) begin
          hold_q[cls] <= HOLD_W'(WINDOW);
        end else if (hold_q[cls] != '0) begin
          hold_q[cls] <= hold_q[cls] - HOLD_W'(1);
        end
      end
      if (grant_found) begin
        next_class_q <= (grant_class == CLS_CPL) ? 2'd0 : 2'(grant_class) + 2'd1;
      end
    end
  end

endmodule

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

    output kntb_credit_inc_t [NUM_CLASSES-1:0] grant,
    output kntb_credit_inc_t [NUM_CLASSES-1:0] grant_port
);

  localparam int unsigned HOLD_W = $clog2(WINDOW + 1);

  // The controller takes its own copy of the grant, so that the port load stays off the account's
  // adders. Both are kept, because synthesis would otherwise join the two equal registers.
  (* keep *) kntb_credit_inc_t [NUM_CLASSES-1:0] grant_q;
  (* keep *) kntb_credit_inc_t [NUM_CLASSES-1:0] grant_port_q;

  assign grant = grant_q;
  assign grant_port = grant_port_q;

  // grants of the last WINDOW decisions, which the candidates have not seen. A
  // class is granted at most once in WINDOW cycles, so the window holds at
  // most one grant per class, kept with the class while its hold runs.
  // Reserves are not split out of the window, so a grant of one class briefly
  // holds back the others even when it fits in its own reserve.
  logic [NUM_CLASSES-1:0][HOLD_W-1:0] hold_q;
  count_t [NUM_CLASSES-1:0] held_cells_q;
  count_t [NUM_CLASSES-1:0] held_headers_q;
  logic [NUM_CLASSES-1:0] in_window;
  count_t window_cells;
  count_t window_headers;

  always_comb begin
    window_cells   = '0;
    window_headers = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      in_window[cls] = hold_q[cls] != '0;
      window_cells   = window_cells + (in_window[cls] ? held_cells_q[cls] : '0);
      window_headers = window_headers + (in_window[cls] ? held_headers_q[cls] : '0);
    end
  end

  // class choice, round robin over the classes that fit
  logic [NUM_CLASSES-1:0] class_fits;
  logic [1:0] next_class_q;
  logic grant_found;
  kntb_class_e grant_class;
  kntb_credit_inc_t [NUM_CLASSES-1:0] grant_next;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_fits[cls] = grant_wanted[cls] && !in_window[cls]
          && window_cells <= cell_margin[cls] && window_headers <= header_margin[cls];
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
    grant_next  = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (grant_found && grant_class == kntb_class_e'(cls)) begin
        grant_next[cls].hdr  = HDR_CREDIT_INC_W'(header_grant[cls]);
        grant_next[cls].data = DATA_CREDIT_INC_W'(data_grant[cls]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_class_q <= '0;
      grant_q <= '0;
      grant_port_q <= '0;
      hold_q <= '0;
      held_cells_q <= '0;
      held_headers_q <= '0;
    end else begin
      grant_q <= grant_next;
      grant_port_q <= grant_next;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (grant_found && grant_class == kntb_class_e'(cls)) begin
          hold_q[cls] <= HOLD_W'(WINDOW);
          held_cells_q[cls] <= grant_cost[cls];
          held_headers_q[cls] <= header_grant[cls];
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

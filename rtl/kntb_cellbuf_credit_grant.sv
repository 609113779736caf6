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
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      in_window[cls] = hold_q[cls] != '0;
    end
  end

  // The window sums of the next cycle are registered for the holds that stay open and, for
  // every class, with its own grant added. The decision only registers which class it granted,
  // and the sums are selected from flops in the next cycle, so no adder follows the decision.
  count_t staying_cells;
  count_t staying_headers;
  count_t [NUM_CLASSES-1:0] granted_cells;
  count_t [NUM_CLASSES-1:0] granted_headers;
  count_t staying_cells_q;
  count_t staying_headers_q;
  count_t [NUM_CLASSES-1:0] granted_cells_q;
  count_t [NUM_CLASSES-1:0] granted_headers_q;
  logic [NUM_CLASSES-1:0] granted_q;

  always_comb begin
    staying_cells   = '0;
    staying_headers = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (hold_q[cls] > HOLD_W'(1)) begin
        staying_cells   = staying_cells + held_cells_q[cls];
        staying_headers = staying_headers + held_headers_q[cls];
      end
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      granted_cells[cls]   = staying_cells + grant_cost[cls];
      granted_headers[cls] = staying_headers + header_grant[cls];
    end
  end

  always_comb begin
    window_cells   = staying_cells_q;
    window_headers = staying_headers_q;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (granted_q[cls]) begin
        window_cells   = granted_cells_q[cls];
        window_headers = granted_headers_q[cls];
      end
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
      staying_cells_q <= '0;
      staying_headers_q <= '0;
      granted_cells_q <= '0;
      granted_headers_q <= '0;
      granted_q <= '0;
    end else begin
      grant_q <= grant_next;
      grant_port_q <= grant_next;
      // A class out of the window loads its candidate in every cycle, which is the grant's own
      // value in the cycle it is granted, so the decision enables none of these counts.
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (!in_window[cls]) begin
          held_cells_q[cls] <= grant_cost[cls];
          held_headers_q[cls] <= header_grant[cls];
        end
        if (grant_found && grant_class == kntb_class_e'(cls)) begin
          hold_q[cls] <= HOLD_W'(WINDOW);
        end else if (hold_q[cls] != '0) begin
          hold_q[cls] <= hold_q[cls] - HOLD_W'(1);
        end
      end
      staying_cells_q <= staying_cells;
      staying_headers_q <= staying_headers;
      granted_cells_q <= granted_cells;
      granted_headers_q <= granted_headers;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        granted_q[cls] <= grant_found && grant_class == kntb_class_e'(cls);
      end
      if (grant_found) begin
        next_class_q <= (grant_class == CLS_CPL) ? 2'd0 : 2'(grant_class) + 2'd1;
      end
    end
  end

endmodule

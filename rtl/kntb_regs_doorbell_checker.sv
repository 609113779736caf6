// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_regs_doorbell_checker
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic engine_doorbell_write,
  input kntb_reg_sel_t engine_doorbell_sel,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][REG_DATA_W-1:0] bell_q,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_MESSAGES-1:0][REG_DATA_W-1:0] message_q,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_MESSAGES-1:0] full_q,
  input kntb_raise_t raise_q
);

  // a raise follows a write of the doorbell page by one cycle
  a_raise_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) raise_q.valid |-> $past(
    engine_doorbell_write
  ));

  a_write_is_doorbell :
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_doorbell_write |-> engine_doorbell_sel.kind == REG_DOORBELL
                       && engine_doorbell_sel.index[6:5] != engine_doorbell_sel.port);

  for (genvar sender = 0; sender < NUM_PORTS; sender++) begin : g_sender
    // a host has no doorbell or message toward itself
    a_no_own_bell :
    assert property (@(posedge clk) disable iff (!rst_n) bell_q[sender][sender] == '0);

    a_no_own_message :
    assert property (@(posedge clk) disable iff (!rst_n) full_q[sender][sender] == '0);

    for (genvar receiver = 0; receiver < NUM_PORTS; receiver++) begin : g_receiver
      for (genvar message = 0; message < NUM_MESSAGES; message++) begin : g_message
        // a full message keeps its data until the reader acknowledges it
        a_full_message_kept :
        assert property (@(posedge clk) disable iff (!rst_n)
                         full_q[sender][receiver][message] |=> $stable(
          message_q[sender][receiver][message]
        ));

        // full rises only with a write by the sender
        a_full_by_writer :
        assert property (@(posedge clk) disable iff (!rst_n) $rose(
          full_q[sender][receiver][message]
        ) |-> $past(
          engine_doorbell_write && engine_doorbell_sel.port == kntb_port_t'(sender)
                && engine_doorbell_sel.index[6:5] == kntb_port_t'(receiver)
        ));
      end
    end
  end

endmodule

bind kntb_regs_doorbell kntb_regs_doorbell_checker u_doorbell_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .engine_doorbell_write(engine_doorbell_write),
  .engine_doorbell_sel  (engine_doorbell_sel),
  .bell_q               (bell_q),
  .message_q            (message_q),
  .full_q               (full_q),
  .raise_q              (raise_q)
);

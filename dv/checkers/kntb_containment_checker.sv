// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_containment_checker
  import kntb_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 8
) (
    input logic clk,
    input logic rst_n,

    // enqueue port of each buffer
    input logic [NUM_PORTS-1:0] ing_cbuf_enq_valid,
    input logic [NUM_PORTS-1:0] cbuf_ing_enq_ready,
    input kntb_enq_op_e [NUM_PORTS-1:0] ing_cbuf_enq_op,
    input kntb_port_t [NUM_PORTS-1:0] ing_cbuf_enq_dest,
    input kntb_class_e [NUM_PORTS-1:0] ing_cbuf_enq_class,
    input kntb_desc_idx_t [NUM_PORTS-1:0] ing_cbuf_enq_link_idx,
    input kntb_desc_idx_t [NUM_PORTS-1:0] cbuf_ing_enq_idx,

    // queues of each buffer, indexed [buffer][client][class]
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] cbuf_egr_voq_nonempty,

    // descriptors and cells charged in each buffer
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][NUM_CLASSES-1:0] buffer_dest_queued,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][kntb_cellbuf_pkg::COUNT_W-1:0] buffer_queued_descs,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][kntb_cellbuf_pkg::COUNT_W-1:0] buffer_queued_cells,

    // containment
    input logic [NUM_PORTS-1:0] ctn_fenced,
    input logic [NUM_PORTS-1:0] ctn_unavail,
    input logic [NUM_PORTS-1:0] ctn_purge,
    input logic [NUM_PORTS-1:0] ctn_purge_fence,
    input kntb_ctn_status_t [NUM_PORTS-1:0] ctn_regs_status
);

  localparam int unsigned P = int'(CLS_P);
  localparam int unsigned NP = int'(CLS_NP);
  localparam int unsigned CPL = int'(CLS_CPL);

  logic [NUM_PORTS-1:0] enq_fire;
  logic [NUM_PORTS-1:0] purged_q;
  logic [NUM_PORTS-1:0] fence_purged_q;
  logic [NUM_PORTS-1:0] purge_issued;
  logic [NUM_PORTS-1:0] fence_purge_issued;
  logic [NUM_PORTS-1:0] contained;
  logic [NUM_PORTS-1:0] done_rise;
  logic [NUM_PORTS-1:0] done_prev_q;
  logic [NUM_PORTS-1:0][NUM_DESCS-1:0] held_q;
  logic [NUM_PORTS-1:0] enq_waiting_q;
  logic [NUM_PORTS-1:0] unavail_d1_q;
  logic [NUM_PORTS-1:0] unavail_d2_q;
  logic [NUM_PORTS-1:0] fenced_d1_q;
  logic [NUM_PORTS-1:0] fenced_d2_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] op_unavail_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] op_unavail;
  logic [NUM_PORTS-1:0] op_fenced_q;
  logic [NUM_PORTS-1:0] op_fenced;
  logic [NUM_PORTS-1:0][2:0] closed_q;

  assign enq_fire = ing_cbuf_enq_valid & cbuf_ing_enq_ready;

  // A TLP toward x that a port accepted before x became unavailable may reach its queue after the
  // purge of x has begun, when it waited at the enqueue port. The ingress takes ctn_unavail and
  // ctn_fenced through one register before it decides, so an operation first presented in cycle L
  // was decided with the values of cycle L - 2 and keeps them while it waits.
  always_comb begin
    for (int buffer = 0; buffer < NUM_PORTS; buffer++) begin
      op_unavail[buffer] = enq_waiting_q[buffer] ? op_unavail_q[buffer] : unavail_d2_q;
      op_fenced[buffer]  = enq_waiting_q[buffer] ? op_fenced_q[buffer] : fenced_d2_q[buffer];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_waiting_q <= '0;
      unavail_d1_q <= '0;
      unavail_d2_q <= '0;
      fenced_d1_q <= '0;
      fenced_d2_q <= '0;
      op_unavail_q <= '0;
      op_fenced_q <= '0;
      closed_q <= '0;
    end else begin
      enq_waiting_q <= ing_cbuf_enq_valid & ~cbuf_ing_enq_ready;
      unavail_d1_q <= ctn_unavail;
      unavail_d2_q <= unavail_d1_q;
      fenced_d1_q <= ctn_fenced;
      fenced_d2_q <= fenced_d1_q;
      op_unavail_q <= op_unavail;
      op_fenced_q <= op_fenced;
      for (int port = 0; port < NUM_PORTS; port++) begin
        closed_q[port] <= {closed_q[port][1:0], purge_issued[port]} & {3{ctn_unavail[port]}};
      end
    end
  end

  // purges of a port since it became unavailable, and fence purges since it was fenced
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purged_q <= '0;
      fence_purged_q <= '0;
      done_prev_q <= '0;
    end else begin
      purged_q <= purge_issued & ctn_unavail;
      fence_purged_q <= fence_purge_issued & ctn_fenced;
      for (int port = 0; port < NUM_PORTS; port++) begin
        done_prev_q[port] <= ctn_regs_status[port].purge_done;
      end
    end
  end

  always_comb begin
    purge_issued = purged_q | ctn_purge;
    fence_purge_issued = fence_purged_q | (ctn_fenced & ctn_purge & ctn_purge_fence);
    for (int port = 0; port < NUM_PORTS; port++) begin
      contained[port] = ctn_regs_status[port].purge_done;
      done_rise[port] = ctn_regs_status[port].purge_done && !done_prev_q[port];
    end
  end

  // descriptors held for split reads, by buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int buffer = 0; buffer < NUM_PORTS; buffer++) begin
        if (enq_fire[buffer] && ing_cbuf_enq_op[buffer] == ENQ_HOLD) begin
          held_q[buffer][cbuf_ing_enq_idx[buffer]] <= 1'b1;
        end
        if (enq_fire[buffer] && ing_cbuf_enq_op[buffer] inside {ENQ_LINK, ENQ_FREE}) begin
          held_q[buffer][ing_cbuf_enq_link_idx[buffer]] <= 1'b0;
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [NUM_PORTS-1:0] linked_toward;
    logic [NUM_PORTS-1:0] decided_unavailable;
    logic linked_walked_own;
    logic [NUM_PORTS-1:0] queues_toward;
    logic own_queues;
    logic [NUM_PORTS-1:0] charged_toward;
    logic own_charged;

    always_comb begin
      for (int buffer = 0; buffer < NUM_PORTS; buffer++) begin
        linked_toward[buffer] = buffer != port && enq_fire[buffer] &&
            ing_cbuf_enq_dest[buffer] == PORT_W'(port) &&
            ing_cbuf_enq_op[buffer] inside {ENQ_QUEUE, ENQ_LINK, ENQ_SYNTH};
        queues_toward[buffer] = buffer != port && cbuf_egr_voq_nonempty[buffer][port] != '0;
        charged_toward[buffer] = buffer != port && (buffer_dest_queued[buffer][port][P] ||
            buffer_dest_queued[buffer][port][CPL]);
        decided_unavailable[buffer] = op_unavail[buffer][port];
      end
      linked_walked_own = enq_fire[port] &&
          ((ing_cbuf_enq_op[port] == ENQ_QUEUE && ing_cbuf_enq_class[port] != CLS_CPL) ||
           (ing_cbuf_enq_op[port] inside {ENQ_QUEUE, ENQ_LINK, ENQ_SYNTH} &&
            ing_cbuf_enq_dest[port] == PORT_W'(port)));
      own_queues = cbuf_egr_voq_nonempty[port][port] != '0;
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        own_queues = own_queues || cbuf_egr_voq_nonempty[port][dest][P] ||
            cbuf_egr_voq_nonempty[port][dest][NP];
      end
      own_charged = buffer_queued_descs[port][P] != '0 || buffer_queued_descs[port][NP] != '0 ||
          buffer_queued_cells[port][P] != '0 || buffer_queued_cells[port][NP] != '0;
    end

    // After the purge only a TLP decided while the port was available may still be linked toward
    // it, and it must never show in a queue toward the port, which the purge keeps closed from
    // the third cycle after its pulse.
    assert property (@(posedge clk) disable iff (!rst_n)
        purge_issued[port] && ctn_unavail[port] |-> (linked_toward & decided_unavailable) == '0)
    else $error({"containment: a buffer linked a descriptor toward port %0d that it took after the ",
                 "port became unavailable (%b)"}, port, linked_toward & decided_unavailable);

    assert property (@(posedge clk) disable iff (!rst_n)
        closed_q[port][2] && ctn_unavail[port] |-> queues_toward == '0)
    else $error("containment: a queue toward port %0d is in use after its purge (%b)", port,
                queues_toward);

    assert property (@(posedge clk) disable iff (!rst_n)
        fence_purge_issued[port] && ctn_fenced[port] |-> !(linked_walked_own && op_fenced[port]))
    else $error("containment: buffer %0d linked a request of its fenced port taken after the fence",
                port);

    // once contained, a fenced port has nothing left to add, free or answer in its own buffer
    assert property (@(posedge clk) disable iff (!rst_n)
        contained[port] && ctn_fenced[port] |-> !enq_fire[port])
    else $error("containment: buffer %0d accepted an enqueue operation while contained", port);

    // every queue walked for the port is empty when it reports contained
    assert property (@(posedge clk) disable iff (!rst_n)
        done_rise[port] |-> queues_toward == '0)
    else $error("containment: port %0d reports contained with queues toward it (%b)",
                port, queues_toward);

    // Completions the fenced port received before the fence are kept, so only its requests,
    // posted writes and local queue must be gone.
    assert property (@(posedge clk) disable iff (!rst_n)
        done_rise[port] && ctn_fenced[port] |-> !own_queues)
    else $error("containment: fenced port %0d reports contained with its own queues in use", port);

    // A free reaches the charges and the held set a few cycles after the unit that issued it
    // reports done, so these are checked SETTLE_CYCLES later. Rejected reads toward the port
    // stay charged until the local unit answers them.
    assert property (@(posedge clk) disable iff (!rst_n)
        done_rise[port] |-> ##SETTLE_CYCLES !ctn_unavail[port] || charged_toward == '0)
    else $error("containment: port %0d contained with descriptors toward it still charged (%b)",
                port, charged_toward);

    assert property (@(posedge clk) disable iff (!rst_n)
        done_rise[port] && ctn_fenced[port] |->
        ##SETTLE_CYCLES !ctn_fenced[port] || (!own_charged && held_q[port] == '0))
    else $error({"containment: fenced port %0d contained with its own descriptors in use ",
                 "(descriptors P %0d NP %0d, cells P %0d NP %0d, held %0d)"},
                port, $signed(buffer_queued_descs[port][P]), $signed(buffer_queued_descs[port][NP]),
                $signed(buffer_queued_cells[port][P]), $signed(buffer_queued_cells[port][NP]),
                $countones(held_q[port]));
  end

endmodule

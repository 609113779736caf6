// the reset is sampled by disable iff here and used asynchronously in the design
/* verilator lint_off SYNCASYNCNET */
module kntb_egress_stale_checker
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] stale_q,
    input logic [NUM_PORTS-1:0] head_stale_valid,
    input logic [NUM_PORTS-1:0] head_stale_epoch,
    input logic [NUM_PORTS-1:0] ing_egr_contain_epoch,
    input logic [NUM_PORTS-1:0] purge_stale_drain_pop,
    input logic [NUM_PORTS-1:0] purge_stale_discard_pop,
    input logic [NUM_PORTS-1:0] stale_drop,
    input logic [NUM_PORTS-1:0] egr_regs_stale_drop
);

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    // only a completion of the older epoch of a peer under the request is dropped
    stale_drop_is_older :
    assert property (@(posedge clk) disable iff (!rst_n)
      stale_drop[source] |-> stale_q[source] && head_stale_valid[source] &&
        head_stale_epoch[source] != ing_egr_contain_epoch[source]);

    // every count is a completion that left its queue under the request
    stale_count_is_pop :
    assert property (@(posedge clk) disable iff (!rst_n) egr_regs_stale_drop[source] |-> $past(
        stale_drop[source] && (purge_stale_drain_pop[source] || purge_stale_discard_pop[source])
    ));

    if (source == PORT) begin : g_own
      no_own_stale_drop :
      assert property (@(posedge clk) disable iff (!rst_n) !stale_drop[source]);
    end : g_own

    stale_drop_cover :
    cover property (@(posedge clk) disable iff (!rst_n) egr_regs_stale_drop[source]);
  end : g_source

endmodule

bind kntb_egress_stale kntb_egress_stale_checker #(
    .PORT(PORT)
) u_stale_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .stale_q                (stale_q),
    .head_stale_valid       (head_stale_valid),
    .head_stale_epoch       (head_stale_epoch),
    .ing_egr_contain_epoch  (ing_egr_contain_epoch),
    .purge_stale_drain_pop  (purge_stale_drain_pop),
    .purge_stale_discard_pop(purge_stale_discard_pop),
    .stale_drop             (stale_drop),
    .egr_regs_stale_drop    (egr_regs_stale_drop)
);

module kntb_egress_stale
  import kntb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] ctn_egr_stale_drop,
    input logic [NUM_PORTS-1:0] ing_egr_contain_epoch,

    // completion head of every peer source
    input logic [NUM_PORTS-1:0] head_stale_valid,
    input logic [NUM_PORTS-1:0] head_stale_load,
    input logic [NUM_PORTS-1:0] head_stale_epoch,
    input logic [NUM_PORTS-1:0] purge_stale_drain_pop,
    input logic [NUM_PORTS-1:0] purge_stale_discard_pop,
    input logic [NUM_PORTS-1:0] purge_stale_mark_drop,

    output logic [NUM_PORTS-1:0] stale_drop,
    output logic [NUM_PORTS-1:0] stale_reseg_drop,
    output logic [NUM_PORTS-1:0] egr_regs_stale_drop
);

  logic [NUM_PORTS-1:0] stale_q;
  logic [NUM_PORTS-1:0] fresh_q;
  logic [NUM_PORTS-1:0] dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
      fresh_q <= '0;
    end else begin
      stale_q <= ctn_egr_stale_drop;
      fresh_q <= head_stale_load;
    end
  end

  // A head of the older epoch is dropped from its second cycle, as a marked
  // head is, so that the piece register has seen it before it leaves.
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      stale_drop[source] = stale_q[source] && (source != PORT) && head_stale_valid[source] &&
          !fresh_q[source] && (head_stale_epoch[source] != ing_egr_contain_epoch[source]);
      stale_reseg_drop[source] = stale_drop[source] && purge_stale_drain_pop[source];
      dropped[source] = stale_drop[source] && ((purge_stale_drain_pop[source] &&
          !purge_stale_mark_drop[source]) || purge_stale_discard_pop[source]);
    end
  end

  // one count per dropped completion, toward the drop counter of its source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_regs_stale_drop <= '0;
    end else begin
      egr_regs_stale_drop <= dropped;
    end
  end

endmodule

module sched_harness
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cand_valid,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cand_met,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cand_long,
  input logic [NUM_PORTS-1:0] trk_avail
);

  localparam int unsigned SERVICE_BOUND = 24;
  localparam int unsigned WAIT_W = 6;

  logic [1:0] reset_count = '0;
  logic rst_n;
  kntb_sched_cand_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] cand;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] eligible;
  logic grant_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] grant;
  kntb_port_t grant_source;
  kntb_class_e grant_class;
  kntb_credit_inc_t [NUM_CLASSES-1:0] credit;
  kntb_credit_infinite_t [NUM_CLASSES-1:0] credit_infinite;
  logic [NUM_PORTS-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][WAIT_W-1:0] wait_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] credit_stall;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end
  assign rst_n = (reset_count == 2'd3);

  // heads of 256 or 512 bytes, weight one, infinite credits, no caps
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      weight[source] = WEIGHT_W'(1);
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        cand[source][cls].valid = cand_valid[source][cls];
        cand[source][cls].met = cand_met[source][cls];
        cand[source][cls].needs_tag = (cls == int'(CLS_NP));
        cand[source][cls].data_need = '0;
        cand[source][cls].cost = cand_long[source][cls] ? COST_W'(512) : COST_W'(256);
        cand[source][cls].reserve_cells = '0;
        eligible[source][cls] = cand_valid[source][cls] && cand_met[source][cls] &&
            ((cls != int'(CLS_NP)) || trk_avail[source]);
      end
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      credit[cls] = '0;
      credit_infinite[cls] = '{hdr: 1'b1, data: 1'b1};
    end
  end

  kntb_sched u_sched (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_sched_weight        (weight),
    .regs_sched_bucket_rate   ('0),
    .regs_sched_bucket_depth  ('0),
    .head_sched_cand          (cand),
    .trk_sched_avail          (trk_avail),
    .trk_sched_head_next      ('0),
    .cbuf_sched_split_room    ('0),
    .issue_sched_ready        (1'b1),
    .ctl_sched_credit         (credit),
    .ctl_sched_credit_infinite(credit_infinite),
    .sched_grant_valid        (grant_valid),
    .sched_grant              (grant),
    .sched_grant_source       (grant_source),
    .sched_grant_class        (grant_class),
    .sched_credit_stall       (credit_stall)
  );

  // cycles each head has stayed eligible without a grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (!eligible[source][cls] || grant[source][cls]) begin
            wait_q[source][cls] <= '0;
          end else if (wait_q[source][cls] != '1) begin
            wait_q[source][cls] <= wait_q[source][cls] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          assert (wait_q[source][cls] < WAIT_W'(SERVICE_BOUND));
          assert (!grant[source][cls] || eligible[source][cls]);
        end
      end
      assert (grant_valid == (|eligible));
    end
  end

endmodule

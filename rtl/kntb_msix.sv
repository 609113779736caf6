module kntb_msix
  import kntb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input kntb_port_cfg_t ctl_msix_port_cfg,

  // requests of the register file, one slot each
  input logic regs_msix_req_valid,
  input kntb_msix_req_t regs_msix_req,
  output logic msix_regs_credit,

  // posted enqueue counts of every source toward this port
  input kntb_seq_t [NUM_PORTS-1:0] ing_msix_posted_enq_seq,

  // internal source toward the egress of this port
  output logic msix_egr_valid,
  output kntb_internal_tlp_t msix_egr_tlp,
  input logic egr_msix_pop,

  // own port fenced by containment
  input logic ctn_msix_fenced
);

  localparam int unsigned TLP_W = $bits(kntb_internal_tlp_t);

  if (PORT >= NUM_PORTS) begin : g_port_check
    $error("kntb_msix: PORT %0d out of range", PORT);
  end

  logic req_valid_q;
  kntb_msix_req_t req_q;
  kntb_internal_tlp_t built;
  logic credit_q;
  logic fenced_q;
  logic head_valid;
  logic drop;
  logic queue_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      req_valid_q <= regs_msix_req_valid;
      if (regs_msix_req_valid) begin
        req_q <= regs_msix_req;
      end
    end
  end

  // the stamp is taken after the register write that raised the vector has executed, so it
  // covers every posted write that was enqueued ahead of that write
  always_comb begin
    built.hdr = '0;
    built.hdr.tlp_type = TLP_MWR;
    built.hdr.addr = {req_q.addr, 2'b00};
    built.hdr.requester_id = ctl_msix_port_cfg.bdf;
    built.hdr.length = LEN_W'(1);
    built.hdr.first_be = '1;
    built.data = {32'd0, req_q.data};
    built.stamp = ing_msix_posted_enq_seq;
  end

  // Writes toward a fenced host are dropped at the head and their slots given
  // back, because the host has been reset. The level is registered as in the
  // egress of this port, which stops granting in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_q <= 1'b0;
    end else begin
      fenced_q <= ctn_msix_fenced;
    end
  end

  assign drop = fenced_q && head_valid;
  assign queue_pop = egr_msix_pop || drop;
  assign msix_egr_valid = head_valid && !fenced_q;

  kntb_local_fifo #(
    .WIDTH(TLP_W),
    .DEPTH(MSIX_SLOTS)
  ) u_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(req_valid_q),
    .push_data (built),
    .pop       (queue_pop),
    .head_valid(head_valid),
    .head_data (msix_egr_tlp)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= queue_pop;
    end
  end

  assign msix_regs_credit = credit_q;

  logic unused_cfg;
  assign unused_cfg = ^ctl_msix_port_cfg;

endmodule

module kntb_regs_engine
  import kntb_pkg::*;
  import kntb_regs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // management front end
  input logic axil_engine_req_valid,
  input logic axil_engine_req_write,
  input logic [AXIL_ADDR_W-1:0] axil_engine_req_addr,
  input logic [AXIL_DATA_W-1:0] axil_engine_req_wdata,
  input logic [AXIL_DATA_W/8-1:0] axil_engine_req_wstrb,
  output logic engine_axil_req_grant,
  output logic engine_axil_done_valid,
  output logic engine_axil_done_write,
  output logic engine_axil_done_error,
  output logic [AXIL_DATA_W-1:0] engine_axil_done_data,

  // bar0 queues
  input logic [NUM_PORTS-1:0] local_regs_req_valid,
  input kntb_bar0_req_t [NUM_PORTS-1:0] local_regs_req,
  output logic [NUM_PORTS-1:0] regs_local_req_credit,
  output logic [NUM_PORTS-1:0] regs_local_rsp_valid,
  output kntb_bar0_rsp_t [NUM_PORTS-1:0] regs_local_rsp,

  // execute stage
  output logic engine_write,
  output kntb_reg_sel_t engine_sel,
  output logic [BE_W-1:0] engine_be,
  output logic [REG_DATA_W-1:0] engine_wdata,
  output logic [REQUESTER_W-1:0] engine_requester,
  input kntb_lock_t [NUM_PORTS-1:0] cfg_engine_lock,
  input logic [NUM_PORTS-1:0] contain_engine_fenced,
  output logic [NUM_PORTS-1:0] engine_bar0_drop,
  output logic engine_remote_read,
  input logic lookup_engine_done,
  output logic [NUM_PORTS-1:0] regs_ing_lookup_commit,
  output kntb_err_event_t [NUM_PORTS-1:0] engine_err,

  // second stage
  output kntb_reg_sel_t engine_read_sel,
  input logic [REG_DATA_W-1:0] read_engine_data
);

  localparam int unsigned QUEUE_W = $bits(kntb_bar0_req_t);

  // one access as granted, each dw decoded separately
  typedef struct packed {
    logic valid;
    logic [REQUESTER_W-1:0] requester;
    logic write;
    logic dropped;
    logic global_space;
    logic bad_space;
    kntb_port_t port;
    logic two_dw;
    logic [1:0][OFFSET_W-1:2] offset;
    logic [1:0][BE_W-1:0] be;
    logic [1:0][REG_DATA_W-1:0] data;
    logic [1:0] remote;
  } kntb_access_t;

  // the dw that executes next, so the decode starts at a flop
  typedef struct packed {
    logic [OFFSET_W-1:2] offset;
    logic [BE_W-1:0] be;
    logic [REG_DATA_W-1:0] data;
    logic remote;
  } kntb_dw_t;

  // second stage, read mux and responses
  typedef struct packed {
    logic valid;
    logic [REQUESTER_W-1:0] requester;
    logic write;
    logic dw_index;
    logic last;
    logic mgmt_error;
    kntb_reg_sel_t sel;
  } kntb_stage2_t;

  // third stage, responses
  typedef struct packed {
    logic valid;
    logic [REQUESTER_W-1:0] requester;
    logic write;
    logic dw_index;
    logic last;
    logic mgmt_error;
  } kntb_stage3_t;

  logic running_q;
  logic [NUM_PORTS-1:0] queue_valid;
  kntb_bar0_req_t [NUM_PORTS-1:0] queue_head;
  logic [NUM_PORTS-1:0] credit_q;
  logic [NUM_PORTS-1:0] bar0_drop_q;

  logic [NUM_REQUESTERS-1:0] arb_request;
  logic [NUM_REQUESTERS-1:0] arb_pick;
  logic [NUM_REQUESTERS-1:0] arb_grant;
  logic [REQUESTER_W-1:0] arb_last_q;
  logic arb_accept;
  logic [(1 << REQUESTER_W)-1:0] arb_request_padded;
  kntb_access_t access_q;
  kntb_access_t access_d;
  logic dw_index_q;
  kntb_dw_t dw_q;
  logic access_error_q;
  logic access_lookup_q;

  logic [OFFSET_W-1:0] dw_addr;
  kntb_reg_sel_t dw_sel;
  logic dw_from_host;
  logic dw_locked;
  logic dw_unmapped;
  logic dw_stall;
  logic dw_last;
  logic access_done;

  logic [NUM_PORTS-1:0] lookup_commit_q;
  logic [NUM_PORTS-1:0] lookup_commit_d;
  kntb_err_event_t [NUM_PORTS-1:0] bar0_err_q;
  kntb_err_event_t [NUM_PORTS-1:0] bar0_err_d;

  kntb_stage2_t stage2_q;
  kntb_stage2_t stage2_d;
  logic [REG_DATA_W-1:0] rsp_low_q;
  logic [NUM_PORTS-1:0] rsp_valid_q;
  kntb_bar0_rsp_t [NUM_PORTS-1:0] rsp_q;
  kntb_stage3_t stage3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (!running_q) begin
      running_q <= 1'b1;
    end
  end

  // bar0 requests enter a queue of REGS_BAR0_SLOTS per port, and every grant gives one slot back
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue
    logic [QUEUE_W-1:0] head;

    kntb_local_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(REGS_BAR0_SLOTS)
    ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(local_regs_req_valid[port]),
      .push_data (local_regs_req[port]),
      .pop       (arb_grant[port]),
      .head_valid(queue_valid[port]),
      .head_data (head)
    );

    assign queue_head[port] = head;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= arb_grant[NUM_PORTS-1:0];
    end
  end

  assign regs_local_req_credit = credit_q;

  // drop a host access granted while its port is fenced, but still answer a read with zero,
  // because the local unit pairs responses with its reads and counts that drop itself
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar0_drop_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        bar0_drop_q[port] <= arb_grant[port] && contain_engine_fenced[port] && queue_head[port].write;
      end
    end
  end

  assign engine_bar0_drop = bar0_drop_q;

  // round robin over the four hosts and management
  assign arb_request = {axil_engine_req_valid, queue_valid};

  // padded to a power of two, so an index never reads past the end
  assign arb_request_padded = {{(1 << REQUESTER_W) - NUM_REQUESTERS{1'b0}}, arb_request};
  assign arb_accept = running_q && (!access_q.valid || access_done);

  // the pick does not wait for the accept, which only enables the flops, pops and slot returns
  always_comb begin
    arb_pick = '0;
    for (int step = NUM_REQUESTERS; step >= 1; step--) begin
      logic [REQUESTER_W:0] candidate;
      candidate = {1'b0, arb_last_q} + (REQUESTER_W + 1)'(step);
      if (candidate >= (REQUESTER_W + 1)'(NUM_REQUESTERS)) begin
        candidate = candidate - (REQUESTER_W + 1)'(NUM_REQUESTERS);
      end
      if (arb_request_padded[candidate[REQUESTER_W-1:0]]) begin
        arb_pick = '0;
        arb_pick[candidate[REQUESTER_W-1:0]] = 1'b1;
      end
    end
  end

  assign arb_grant = arb_accept ? arb_pick : '0;

  assign engine_axil_req_grant = arb_grant[MGMT_REQUESTER];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_q <= MGMT_REQUESTER;
    end else if (arb_grant != '0) begin
      for (int requester = 0; requester < NUM_REQUESTERS; requester++) begin
        if (arb_grant[requester]) begin
          arb_last_q <= REQUESTER_W'(requester);
        end
      end
    end
  end

  // granted access
  always_comb begin
    access_d = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (arb_pick[port]) begin
        access_d.valid = 1'b1;
        access_d.requester = REQUESTER_W'(port);
        access_d.write = queue_head[port].write;
        access_d.dropped = contain_engine_fenced[port];
        access_d.port = kntb_port_t'(port);
        access_d.two_dw = queue_head[port].two_dw;
        access_d.offset[0] = queue_head[port].offset;
        access_d.offset[1] = queue_head[port].offset + 1'b1;
        access_d.be[0] = queue_head[port].first_be;
        access_d.be[1] = queue_head[port].last_be;
        access_d.data = queue_head[port].data;
        for (int dw = 0; dw < 2; dw++) begin
          access_d.remote[dw] = !queue_head[port].write && !contain_engine_fenced[port]
              && access_d.offset[dw][OFFSET_W-1:11] == {BAR0_LOOKUP_PAGE, 1'b0};
        end
      end
    end
    if (arb_pick[MGMT_REQUESTER]) begin
      access_d.valid = 1'b1;
      access_d.requester = MGMT_REQUESTER;
      access_d.write = axil_engine_req_write;
      access_d.global_space = axil_engine_req_addr[19:16] == 4'd0;
      access_d.bad_space = axil_engine_req_addr[19:16] > 4'(NUM_PORTS);
      access_d.port = kntb_port_t'(axil_engine_req_addr[19:16] - 4'd1);
      access_d.offset[0] = axil_engine_req_addr[15:2];
      access_d.offset[1] = axil_engine_req_addr[15:2];
      access_d.be[0] = axil_engine_req_write ? axil_engine_req_wstrb : '1;
      access_d.data[0] = axil_engine_req_wdata;
      // reads from other units
      access_d.remote[0] = !axil_engine_req_write && !access_d.bad_space
          && (access_d.global_space ?
              axil_engine_req_addr[15:9] == 7'h10 && axil_engine_req_addr[4:3] != 2'd3 :
              axil_engine_req_addr[15:11] == {BAR0_LOOKUP_PAGE, 1'b0});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_q <= '0;
    end else if (arb_accept) begin
      dw_q <= '{
        offset: access_d.offset[0],
        be: access_d.be[0],
        data: access_d.data[0],
        remote: access_d.remote[0]
      };
    end else if (access_q.valid && !dw_stall) begin
      dw_q <= '{
        offset: access_q.offset[1],
        be: access_q.be[1],
        data: access_q.data[1],
        remote: access_q.remote[1]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= '0;
    end else if (arb_accept) begin
      access_q <= access_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_index_q <= 1'b0;
    end else if (arb_accept || !dw_stall) begin
      dw_index_q <= !arb_accept && access_q.valid;
    end
  end

  // execute one dw
  assign dw_addr = {dw_q.offset, 2'b00};
  assign dw_from_host = access_q.requester != MGMT_REQUESTER;
  assign dw_sel = access_q.global_space ? decode_global(
    dw_addr
  ) : decode_bar0(
    dw_addr, access_q.port
  );
  assign dw_unmapped = access_q.bad_space || dw_sel.kind == REG_UNMAPPED;
  assign dw_locked = dw_from_host && access_q.write
      && ((dw_addr[15:12] == BAR0_LOOKUP_PAGE && cfg_engine_lock[access_q.port].lookup)
          || (dw_addr[15:12] == SCHED_PAGE && cfg_engine_lock[access_q.port].sched));
  assign engine_remote_read = access_q.valid && dw_q.remote;
  assign dw_stall = engine_remote_read && !lookup_engine_done;
  assign dw_last = dw_index_q == access_q.two_dw;
  assign access_done = access_q.valid && dw_last && !dw_stall;

  assign engine_write = access_q.valid && access_q.write && !access_q.dropped && !dw_unmapped
      && !dw_locked;
  assign engine_sel = dw_sel;
  assign engine_be = dw_q.be;
  assign engine_wdata = dw_q.data;
  assign engine_requester = access_q.requester;

  // lookup commit leaves together with the new value
  always_comb begin
    lookup_commit_d = '0;
    if (access_done && dw_from_host && access_q.write
        && (access_lookup_q || dw_addr[15:12] == BAR0_LOOKUP_PAGE)) begin
      lookup_commit_d[access_q.requester[PORT_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_commit_q <= '0;
    end else begin
      lookup_commit_q <= lookup_commit_d;
    end
  end

  assign regs_ing_lookup_commit = lookup_commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_lookup_q <= 1'b0;
      access_error_q  <= 1'b0;
    end else if (access_q.valid && !dw_stall) begin
      access_lookup_q <= !access_done && dw_addr[15:12] == BAR0_LOOKUP_PAGE;
      access_error_q  <= !access_done && (dw_unmapped || dw_locked);
    end
  end

  // own bar0 access errors
  always_comb begin
    kntb_tlp_hdr_t hdr;
    hdr = '0;
    hdr.tlp_type = access_q.write ? TLP_MWR : TLP_MRD;
    hdr.addr = ADDR_W'({access_q.offset[0], 2'b00});
    hdr.length = access_q.two_dw ? LEN_W'(2) : LEN_W'(1);
    hdr.first_be = access_q.be[0];
    hdr.last_be = access_q.two_dw ? access_q.be[1] : '0;
    bar0_err_d = '0;
    if (access_done && dw_from_host && !access_q.dropped
        && (access_error_q || dw_unmapped || dw_locked)) begin
      bar0_err_d[access_q.requester[PORT_W-1:0]] = '{
        valid: 1'b1,
        code: ERR_BAR0_ACCESS,
        hdr: hdr
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar0_err_q <= '0;
    end else begin
      bar0_err_q <= bar0_err_d;
    end
  end

  assign engine_err = bar0_err_q;

  // second stage
  always_comb begin
    stage2_d = '0;
    if (access_q.valid && !dw_stall) begin
      stage2_d.valid = 1'b1;
      stage2_d.requester = access_q.requester;
      stage2_d.write = access_q.write;
      stage2_d.dw_index = dw_index_q;
      stage2_d.last = dw_last;
      stage2_d.mgmt_error = dw_unmapped;
      stage2_d.sel = dw_sel;
      if (access_q.bad_space || access_q.dropped) begin
        stage2_d.sel.kind = REG_UNMAPPED;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_q <= '0;
    end else begin
      stage2_q <= stage2_d;
    end
  end

  assign engine_read_sel = stage2_q.sel;

  // third stage, read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_q <= '0;
    end else begin
      stage3_q <= '{
        valid: stage2_q.valid,
        requester: stage2_q.requester,
        write: stage2_q.write,
        dw_index: stage2_q.dw_index,
        last: stage2_q.last,
        mgmt_error: stage2_q.mgmt_error
      };
    end
  end

  // responses
  always_ff @(posedge clk) begin
    if (stage3_q.valid && !stage3_q.last) begin
      rsp_low_q <= read_engine_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (stage3_q.valid && stage3_q.last && !stage3_q.write
            && stage3_q.requester == REQUESTER_W'(port)) begin
          rsp_valid_q[port] <= 1'b1;
          rsp_q[port].error <= 1'b0;
          rsp_q[port].data <= stage3_q.dw_index ? {read_engine_data, rsp_low_q} :
              {32'd0, read_engine_data};
        end
      end
    end
  end

  assign regs_local_rsp_valid = rsp_valid_q;
  assign regs_local_rsp = rsp_q;

  assign engine_axil_done_valid = stage3_q.valid && stage3_q.requester == MGMT_REQUESTER;
  assign engine_axil_done_write = stage3_q.write;
  assign engine_axil_done_error = stage3_q.mgmt_error;
  assign engine_axil_done_data = read_engine_data;

  logic unused_addr;
  assign unused_addr = ^axil_engine_req_addr[1:0];

endmodule

module kntb_sched
  import kntb_pkg::*;
  import kntb_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // programmed shares and caps, indexed by source
  input logic [NUM_PORTS-1:0][  WEIGHT_W-1:0] regs_sched_weight,
  input logic [NUM_PORTS-1:0][ TB_RATE_W-1:0] regs_sched_bucket_rate,
  input logic [NUM_PORTS-1:0][TB_DEPTH_W-1:0] regs_sched_bucket_depth,

  // heads, the internal source in its own port's row
  input kntb_sched_cand_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_sched_cand,
  input logic [NUM_PORTS-1:0] trk_sched_avail,
  input logic [NUM_PORTS-1:0] trk_sched_head_next,
  input logic [CELL_CNT_W-1:0] cbuf_sched_split_room,
  input logic issue_sched_ready,

  // destination credits, and those of granted tlps that the transmit stop removed
  input kntb_credit_inc_t [NUM_CLASSES-1:0] ctl_sched_credit,
  input kntb_credit_infinite_t [NUM_CLASSES-1:0] ctl_sched_credit_infinite,
  input kntb_credit_refund_t [NUM_CLASSES-1:0] stop_sched_refund = '0,
  input logic ctl_sched_restart = 1'b0,

  output logic sched_grant_valid,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_grant,
  output kntb_port_t sched_grant_source,
  output kntb_class_e sched_grant_class,

  // heads held by the destination's credits alone
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] sched_credit_stall
);

  localparam int unsigned CLASS_IDX_W = $clog2(NUM_CLASSES);

  typedef logic signed [CREDIT_W:0] credit_diff_t;
  typedef logic signed [DEFICIT_W:0] deficit_diff_t;
  typedef logic signed [TOKEN_W-1:0] token_t;
  typedef logic signed [CELL_CNT_W+1:0] room_diff_t;

  // registered state
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] credit_hdr_q;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] credit_data_q;
  token_t [NUM_PORTS-1:0] tokens_q;
  logic [NUM_PORTS-1:0][TB_RATE_W-1:0] refill_q;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] deficit_q;
  kntb_port_t source_ptr_q;
  logic [NUM_PORTS-1:0][CLASS_IDX_W-1:0] class_ptr_q;
  room_diff_t room_q;
  logic [CELL_CNT_W-1:0] taken_q;

  // precomputed per candidate
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] hdr_inc;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] data_inc;
  logic [NUM_CLASSES-1:0] hdr_ok;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] hdr_sum;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] hdr_taken_sum;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] data_sum;
  credit_diff_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] data_left;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0] data_taken_sum;
  room_diff_t room_none;
  room_diff_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] room_taken;
  deficit_diff_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] deficit_left;
  deficit_diff_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] deficit_fresh;
  token_t [NUM_PORTS-1:0] token_sum;
  token_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] token_left;
  logic [NUM_PORTS-1:0] token_ok;
  logic [NUM_PORTS-1:0] capped;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] eligible;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] fits;
  logic [NUM_PORTS-1:0] source_eligible;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_choice;
  logic [NUM_PORTS-1:0] source_fits;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] quantum;

  // decision
  logic stay;
  logic [NUM_PORTS-1:0] move_pick;
  logic [NUM_PORTS-1:0] source_pick;
  logic [NUM_CLASSES-1:0] class_pick;
  logic grant_valid;
  kntb_port_t grant_source;
  kntb_class_e grant_class;
  logic [DEFICIT_W-1:0] deficit_granted;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] data_granted;
  token_t [NUM_PORTS-1:0] token_granted;
  room_diff_t room_granted;
  logic [CELL_CNT_W-1:0] taken_granted;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_W-1:0] reserved;

  function automatic logic [NUM_CLASSES-1:0] pick_class(input logic [NUM_CLASSES-1:0] request,
                                                        input logic [CLASS_IDX_W-1:0] pointer);
    logic [NUM_CLASSES-1:0] pick;
    pick = '0;
    for (int step = NUM_CLASSES - 1; step >= 0; step--) begin
      logic [CLASS_IDX_W:0] sum;
      logic [CLASS_IDX_W-1:0] cls;
      sum = {1'b0, pointer} + (CLASS_IDX_W + 1)'(step);
      cls = (sum >= (CLASS_IDX_W + 1)'(NUM_CLASSES)) ?
          CLASS_IDX_W'(sum - (CLASS_IDX_W + 1)'(NUM_CLASSES)) : CLASS_IDX_W'(sum);
      for (int candidate = 0; candidate < NUM_CLASSES; candidate++) begin
        if (cls == CLASS_IDX_W'(candidate) && request[candidate]) begin
          pick = '0;
          pick[candidate] = 1'b1;
        end
      end
    end
    return pick;
  endfunction

  // deficit covers cost, by a prefix tree of greater and equal terms, because a compare written as
  // the sign of the deficit subtract would share its ripple carry on the grant path
  function automatic logic covers(input logic [DEFICIT_W-1:0] deficit,
                                  input logic [COST_W-1:0] cost);
    logic [DEFICIT_W-1:0] above;
    logic [DEFICIT_W-1:0] level;
    logic [DEFICIT_W-1:0] wide_cost;
    wide_cost = DEFICIT_W'(cost);
    above = deficit & ~wide_cost;
    level = ~(deficit ^ wide_cost);
    for (int span = 1; span < DEFICIT_W; span = span * 2) begin
      for (int low = 0; low + span < DEFICIT_W; low += 2 * span) begin
        above[low] = above[low+span] || (level[low+span] && above[low]);
        level[low] = level[low+span] && level[low];
      end
    end
    return above[0] || level[0];
  endfunction

  // candidate results in parallel
  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      hdr_inc[cls] = CREDIT_W'(ctl_sched_credit[cls].hdr) + CREDIT_W'(stop_sched_refund[cls].hdr);
      data_inc[cls] = CREDIT_W'(ctl_sched_credit[cls].data) +
          CREDIT_W'(stop_sched_refund[cls].data);
      hdr_ok[cls] = credit_hdr_q[cls] != '0;
      hdr_sum[cls] = credit_hdr_q[cls] + hdr_inc[cls];
      hdr_taken_sum[cls] = credit_hdr_q[cls] + hdr_inc[cls] - CREDIT_W'(1);
      data_sum[cls] = credit_data_q[cls] + data_inc[cls];
    end
    room_none = room_diff_t'({1'b0, cbuf_sched_split_room}) - room_diff_t'({1'b0, taken_q});

    for (int source = 0; source < NUM_PORTS; source++) begin
      quantum[source] = weight_quantum(regs_sched_weight[source]);
      capped[source] = regs_sched_bucket_rate[source] != '0;
      token_ok[source] = !capped[source] || !tokens_q[source][TOKEN_W-1];
      token_sum[source] = tokens_q[source] + token_t'(refill_q[source]);

      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        kntb_sched_cand_t cand;
        logic credit_ok;
        logic room_ok;
        room_diff_t room_left;
        cand = head_sched_cand[source][cls];

        data_left[source][cls] = credit_diff_t'({1'b0, credit_data_q[cls]}) -
            credit_diff_t'(cand.data_need);
        data_taken_sum[source][cls] = credit_data_q[cls] + data_inc[cls] -
            CREDIT_W'(cand.data_need);
        // A sub-request whose predecessors have all finished reserves nothing. The tracker's
        // flag only selects between results formed from flops.
        reserved[source][cls] = trk_sched_head_next[source] ? '0 : cand.reserve_cells;
        room_taken[source][cls] = trk_sched_head_next[source] ? room_none :
            room_none - room_diff_t'({1'b0, cand.reserve_cells});
        deficit_left[source][cls] = deficit_diff_t'({1'b0, deficit_q[source]}) -
            deficit_diff_t'(cand.cost);
        deficit_fresh[source][cls] = deficit_diff_t'({1'b0, deficit_q[source]}) +
            deficit_diff_t'({1'b0, quantum[source]}) - deficit_diff_t'(cand.cost);
        token_left[source][cls] = tokens_q[source] + token_t'(refill_q[source]) -
            token_t'({cand.cost, 2'b00});

        credit_ok = (ctl_sched_credit_infinite[cls].hdr || hdr_ok[cls]) &&
            (ctl_sched_credit_infinite[cls].data || !data_left[source][cls][CREDIT_W]);
        room_left = room_q - room_diff_t'({1'b0, cand.reserve_cells});
        room_ok = trk_sched_head_next[source] || !room_left[CELL_CNT_W+1];
        eligible[source][cls] = cand.valid && cand.met && credit_ok && token_ok[source] &&
            (!cand.needs_tag || trk_sched_avail[source]) && room_ok && issue_sched_ready;
        sched_credit_stall[source][cls] = cand.valid && cand.met && !credit_ok &&
            token_ok[source] && (!cand.needs_tag || trk_sched_avail[source]) && room_ok;
        fits[source][cls] = eligible[source][cls] && covers(deficit_q[source], cand.cost);
      end

      source_eligible[source] = |eligible[source];
      class_choice[source] = pick_class(eligible[source], class_ptr_q[source]);
      source_fits[source] = |(class_choice[source] & fits[source]);
    end
  end

  // deficit round robin between sources
  // each source offers only the class in turn, so smaller heads of a source never skip a large
  // one forever
  always_comb begin
    stay = source_fits[source_ptr_q];

    move_pick = '0;
    for (int step = NUM_PORTS; step >= 1; step--) begin
      kntb_port_t source;
      source = source_ptr_q + kntb_port_t'(step);
      if (source_eligible[source]) begin
        move_pick = '0;
        move_pick[source] = 1'b1;
      end
    end

    source_pick  = '0;
    class_pick   = '0;
    grant_source = source_ptr_q;
    if (stay) begin
      source_pick[source_ptr_q] = 1'b1;
      class_pick = class_choice[source_ptr_q];
    end else begin
      source_pick = move_pick;
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (move_pick[source]) begin
          grant_source = kntb_port_t'(source);
          class_pick   = class_choice[source];
        end
      end
    end

    grant_valid = |source_pick;
    grant_class = CLS_P;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (class_pick[cls]) begin
        grant_class = kntb_class_e'(cls);
      end
    end

    for (int source = 0; source < NUM_PORTS; source++) begin
      sched_grant[source] = source_pick[source] ? class_pick : '0;
    end
  end

  assign sched_grant_valid  = grant_valid;
  assign sched_grant_source = grant_source;
  assign sched_grant_class  = grant_class;

  // pick the winner's results with and-or on the one-hot grant, so that synthesis does not share
  // one subtract behind the grant mux
  always_comb begin
    deficit_granted = '0;
    data_granted = '0;
    token_granted = '0;
    room_granted = grant_valid ? '0 : room_none;
    taken_granted = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (sched_grant[source][cls]) begin
          deficit_granted = deficit_granted | (stay ? DEFICIT_W'(deficit_left[source][cls]) :
              DEFICIT_W'(deficit_fresh[source][cls]));
          data_granted[cls] = data_granted[cls] | data_taken_sum[source][cls];
          token_granted[source] = token_granted[source] | token_left[source][cls];
          room_granted = room_granted | room_taken[source][cls];
          taken_granted = taken_granted | reserved[source][cls];
        end
      end
    end
  end

  // split pool room
  // subtract the takes of the two grants before, because the registered room misses them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q  <= '0;
      taken_q <= '0;
    end else begin
      room_q  <= room_granted;
      taken_q <= taken_granted;
    end
  end

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_ptr_q <= '0;
      class_ptr_q  <= '0;
    end else if (grant_valid) begin
      source_ptr_q <= grant_source;
      class_ptr_q[grant_source] <= (grant_class == kntb_class_e'(NUM_CLASSES - 1)) ? '0 :
          CLASS_IDX_W'(grant_class) + CLASS_IDX_W'(1);
    end
  end

  // deficits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
    end else if (grant_valid) begin
      if (!stay && (grant_source != source_ptr_q) && !source_eligible[source_ptr_q]) begin
        deficit_q[source_ptr_q] <= '0;
      end
      deficit_q[grant_source] <= deficit_granted;
    end
  end

  // credits, returns entering one cycle late
  // A link reset restarts the flow control of the link, so the credits are held at zero until the
  // controller grants its initial credits again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_hdr_q  <= '0;
      credit_data_q <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (ctl_sched_credit_infinite[cls].hdr) begin
          credit_hdr_q[cls] <= CREDIT_W'(ctl_sched_credit[cls].hdr);
        end else if (ctl_sched_restart) begin
          credit_hdr_q[cls] <= '0;
        end else if (grant_valid && (grant_class == kntb_class_e'(cls))) begin
          credit_hdr_q[cls] <= hdr_taken_sum[cls];
        end else begin
          credit_hdr_q[cls] <= hdr_sum[cls];
        end

        if (ctl_sched_credit_infinite[cls].data) begin
          credit_data_q[cls] <= CREDIT_W'(ctl_sched_credit[cls].data);
        end else if (ctl_sched_restart) begin
          credit_data_q[cls] <= '0;
        end else if (grant_valid && (grant_class == kntb_class_e'(cls))) begin
          credit_data_q[cls] <= data_granted[cls];
        end else begin
          credit_data_q[cls] <= data_sum[cls];
        end
      end
    end
  end

  // token buckets in quarter bytes, refills entering one cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
      refill_q <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        refill_q[source] <= (capped[source] &&
            (tokens_q[source] < token_t'({regs_sched_bucket_depth[source], 2'b00}))) ?
            regs_sched_bucket_rate[source] : '0;
        if (!capped[source]) begin
          tokens_q[source] <= '0;
        end else if (grant_valid && (grant_source == kntb_port_t'(source))) begin
          tokens_q[source] <= token_granted[source];
        end else begin
          tokens_q[source] <= token_sum[source];
        end
      end
    end
  end

endmodule

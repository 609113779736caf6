module kntb_msix_tb;
  import kntb_pkg::*;

  localparam int PORT = 2;
  localparam int REQUESTS = 3000;

  typedef struct {
    kntb_msix_req_t request;
    kntb_seq_t seq[NUM_PORTS];
  } sent_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  kntb_port_cfg_t ctl_msix_port_cfg;
  logic regs_msix_req_valid;
  kntb_msix_req_t regs_msix_req;
  logic msix_regs_credit;
  kntb_seq_t [NUM_PORTS-1:0] ing_msix_posted_enq_seq;
  logic msix_egr_valid;
  kntb_internal_tlp_t msix_egr_tlp;
  logic egr_msix_pop;
  logic ctn_msix_fenced;
  logic ctn_msix_unavail;
  logic [NUM_PORTS-1:0] ctn_msix_purge;
  logic [NUM_PORTS-1:0] ctn_msix_purge_fence;
  kntb_seq_t [NUM_PORTS-1:0] egr_msix_retired_seq;
  logic msix_regs_write_drop;
  logic fence_seen;
  int fenced_offers;
  int write_drops;

  kntb_msix #(
    .PORT(PORT)
  ) u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctl_msix_port_cfg      (ctl_msix_port_cfg),
    .regs_msix_req_valid    (regs_msix_req_valid),
    .regs_msix_req          (regs_msix_req),
    .msix_regs_credit       (msix_regs_credit),
    .ing_msix_posted_enq_seq(ing_msix_posted_enq_seq),
    .msix_egr_valid         (msix_egr_valid),
    .msix_egr_tlp           (msix_egr_tlp),
    .egr_msix_pop           (egr_msix_pop),
    .ctn_msix_fenced        (ctn_msix_fenced),
    .ctn_msix_unavail       (ctn_msix_unavail),
    .ctn_msix_purge         (ctn_msix_purge),
    .ctn_msix_purge_fence   (ctn_msix_purge_fence),
    .egr_msix_retired_seq   (egr_msix_retired_seq),
    .msix_regs_write_drop   (msix_regs_write_drop)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
  endtask

  // the register file side: requests only while a slot is free
  int slots;
  int sent_count;
  int popped_count;
  int credits_seen;
  sent_t sent[$];
  int send_percent;
  int pop_percent;
  bit traffic_on;
  bit send_now;
  bit seq_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_msix_req_valid <= 1'b0;
      egr_msix_pop <= 1'b0;
      slots = MSIX_SLOTS;
      sent.delete();
    end else begin
      sent_t entry;
      slots += int'(msix_regs_credit);
      credits_seen += int'(msix_regs_credit);

      // the egress checks the head it takes
      if (egr_msix_pop) begin
        popped_count++;
        if (sent.size() == 0) begin
          fail("internal tlp with no request");
        end else begin
          check_tlp(sent.pop_front(), msix_egr_tlp);
        end
      end

      regs_msix_req_valid <= 1'b0;
      if (send_now || traffic_on && slots > 0 && $urandom_range(99, 0) < send_percent) begin
        send_now = 1'b0;
        entry.request.addr = {$urandom, $urandom};
        entry.request.data = $urandom;
        for (int q = 0; q < NUM_PORTS; q++) entry.seq[q] = ing_msix_posted_enq_seq[q];
        sent.push_back(entry);
        regs_msix_req_valid <= 1'b1;
        regs_msix_req <= entry.request;
        slots--;
        sent_count++;
      end

      egr_msix_pop <= 1'b0;
      if (msix_egr_valid && !egr_msix_pop && $urandom_range(99, 0) < pop_percent) begin
        egr_msix_pop <= 1'b1;
      end
      if (slots < 0 || slots > int'(MSIX_SLOTS)) fail($sformatf("slot count %0d", slots));
    end
  end

  // the unit registers the fence, so it sees it one cycle after it is driven
  always @(posedge clk) begin
    if (fence_seen && msix_egr_valid) fenced_offers++;
    if (rst_n && msix_regs_write_drop) write_drops++;
    fence_seen <= ctn_msix_fenced;
  end

  // writes queued and arriving while the own port is fenced are never offered,
  // and every slot comes back
  task automatic fence_phase();
    int popped_before;
    int drops_before;
    popped_before = popped_count;
    drops_before = write_drops;
    send_percent = 100;
    pop_percent = 0;
    traffic_on = 1'b1;
    while (slots != 0) @(posedge clk);
    repeat (3) @(posedge clk);
    if (!msix_egr_valid) fail("fence phase: no write queued at the fence");
    @(negedge clk);
    ctn_msix_fenced = 1'b1;
    repeat (30) @(posedge clk);
    traffic_on = 1'b0;
    repeat (10) @(posedge clk);
    if (slots != int'(MSIX_SLOTS))
      fail($sformatf("fence phase: %0d slots back of %0d", slots, MSIX_SLOTS));
    if (sent.size() <= int'(MSIX_SLOTS)) fail("fence phase: too few writes dropped");
    $display("fence phase: %0d writes dropped", sent.size());
    repeat (2) @(posedge clk);
    if (write_drops - drops_before != sent.size())
      fail($sformatf("fence phase: %0d drop pulses for %0d writes dropped", write_drops - drops_before,
                     sent.size()));
    sent.delete();
    @(negedge clk);
    ctn_msix_fenced = 1'b0;
    pop_percent = 100;
    repeat (20) @(posedge clk);
    if (popped_count != popped_before) fail("fence phase: a dropped write was offered");
    if (fenced_offers != 0) fail($sformatf("fence phase: %0d writes offered while fenced", fenced_offers));
  endtask

  // posted enqueue counts move on by small steps and wrap
  always @(posedge clk) begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (!seq_hold && $urandom_range(3, 0) == 0)
        ing_msix_posted_enq_seq[q] <= ing_msix_posted_enq_seq[q] + 1'b1;
    end
  end

  // a stamp lies between the counts at the request and at the pop, counted modulo the width
  task automatic check_tlp(sent_t expected, kntb_internal_tlp_t tlp);
    kntb_tlp_hdr_t hdr;
    hdr = '0;
    hdr.tlp_type = TLP_MWR;
    hdr.addr = {expected.request.addr, 2'b00};
    hdr.requester_id = ctl_msix_port_cfg.bdf;
    hdr.length = 10'd1;
    hdr.first_be = 4'hF;
    if (tlp.hdr !== hdr) fail($sformatf("header %p, expected %p", tlp.hdr, hdr));
    if (tlp.data !== {32'h0, expected.request.data}) fail($sformatf("data %016h", tlp.data));
    for (int q = 0; q < NUM_PORTS; q++) begin
      kntb_seq_t since_request = tlp.stamp[q] - expected.seq[q];
      kntb_seq_t until_pop = ing_msix_posted_enq_seq[q] - expected.seq[q];
      if (since_request > until_pop)
        fail($sformatf(
             "stamp %0d of port %0d outside %0d to %0d",
             tlp.stamp[q],
             q,
             expected.seq[q],
             ing_msix_posted_enq_seq[q]
             ));
    end
  endtask

  // a stamp is unmet when it is one of the writes enqueued after the retired count
  function automatic bit model_unmet(kntb_seq_t stamp, kntb_seq_t retired, kntb_seq_t enqueued);
    kntb_seq_t next;
    next = retired;
    while (next != enqueued) begin
      next++;
      if (next == stamp) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the unit stamps a request two cycles after it is sent
  task automatic send_request();
    @(negedge clk);
    send_now = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Three writes are queued with stamps for the purged port before, at and
  // past its retired count, and a fourth arrives with the purge. Every write
  // the model finds unmet for that port must be dropped and its slot returned.
  // The other ports are left unmet to show that only the purged port counts.
  task automatic purge_phase(int purged, kntb_seq_t base, bit fence = 1'b1);
    int popped_before;
    int expected_pops;
    int dropped;
    int drops_before;
    sent_t kept[$];
    popped_before = popped_count;
    drops_before = write_drops;
    seq_hold = 1'b1;
    pop_percent = 0;
    traffic_on = 1'b0;
    @(negedge clk);
    for (int q = 0; q < NUM_PORTS; q++) begin
      ing_msix_posted_enq_seq[q] = base + 10'(5 * q);
      egr_msix_retired_seq[q] = base + 10'(5 * q) - 10'd9;
    end
    ing_msix_posted_enq_seq[purged] = base;
    egr_msix_retired_seq[purged] = base + 10'd1;

    send_request();
    @(negedge clk);
    ing_msix_posted_enq_seq[purged] = base + 10'd1;
    send_request();
    @(negedge clk);
    ing_msix_posted_enq_seq[purged] = base + 10'd2;
    send_request();
    @(negedge clk);
    ing_msix_posted_enq_seq[purged] = base + 10'd3;
    repeat (3) @(posedge clk);

    // the request port is registered once more than the purge, so the purge
    // follows one cycle later and both reach the queue in the same cycle
    @(negedge clk);
    send_now = 1'b1;
    @(negedge clk);
    ctn_msix_purge[purged] = 1'b1;
    ctn_msix_purge_fence[purged] = fence;
    @(negedge clk);
    ctn_msix_purge = '0;
    repeat (2) @(posedge clk);

    // the egress moves on past the purged writes
    @(negedge clk);
    egr_msix_retired_seq[purged] = ing_msix_posted_enq_seq[purged];
    if (sent.size() != 4) fail($sformatf("purge phase: %0d writes queued", sent.size()));
    expected_pops = 0;
    foreach (sent[i]) begin
      if (!model_unmet(sent[i].seq[purged], base + 10'd1, base + 10'd3)) begin
        kept.push_back(sent[i]);
        expected_pops++;
      end
    end
    // a block purge frees no posted write of its port, so it cancels nothing
    if (!fence) begin
      kept = sent;
      expected_pops = sent.size();
    end
    dropped = sent.size() - expected_pops;
    if (dropped != (fence ? 2 : 0)) fail($sformatf("purge phase: model drops %0d writes", dropped));
    sent = kept;

    pop_percent = 100;
    repeat (20) @(posedge clk);
    if (sent.size() != 0) fail($sformatf("purge phase: %0d writes not delivered", sent.size()));
    if (popped_count - popped_before != expected_pops)
      fail($sformatf("purge phase: %0d writes offered, expected %0d", popped_count - popped_before,
                     expected_pops));
    if (slots != int'(MSIX_SLOTS))
      fail($sformatf("purge phase: %0d slots back of %0d", slots, MSIX_SLOTS));
    if (write_drops - drops_before != dropped)
      fail($sformatf("purge phase: %0d drop pulses for %0d writes dropped", write_drops - drops_before,
                     dropped));
    $display("%s purge phase of port %0d: %0d writes dropped", fence ? "fence" : "block", purged,
             dropped);
    seq_hold = 1'b0;
  endtask

  // Two ports purged in one cycle. Port a leaves the last two writes unmet and
  // port b the last three, so a write is dropped when either purge finds it
  // unmet and the drops are more than either port alone gives.
  task automatic purge_pair_phase(int port_a, int port_b, kntb_seq_t base);
    int popped_before;
    int expected_pops;
    int dropped;
    int drops_before;
    sent_t kept[$];
    popped_before = popped_count;
    drops_before = write_drops;
    seq_hold = 1'b1;
    pop_percent = 0;
    traffic_on = 1'b0;
    @(negedge clk);
    for (int q = 0; q < NUM_PORTS; q++) begin
      ing_msix_posted_enq_seq[q] = base + 10'(5 * q);
      egr_msix_retired_seq[q] = base + 10'(5 * q) - 10'd9;
    end
    ing_msix_posted_enq_seq[port_a] = base;
    egr_msix_retired_seq[port_a] = base + 10'd1;
    ing_msix_posted_enq_seq[port_b] = base + 10'd100;
    egr_msix_retired_seq[port_b] = base + 10'd100;

    send_request();
    @(negedge clk);
    ing_msix_posted_enq_seq[port_a] = base + 10'd1;
    ing_msix_posted_enq_seq[port_b] = base + 10'd101;
    send_request();
    @(negedge clk);
    ing_msix_posted_enq_seq[port_a] = base + 10'd2;
    send_request();
    @(negedge clk);
    ing_msix_posted_enq_seq[port_a] = base + 10'd3;
    repeat (3) @(posedge clk);

    @(negedge clk);
    send_now = 1'b1;
    @(negedge clk);
    ctn_msix_purge[port_a] = 1'b1;
    ctn_msix_purge[port_b] = 1'b1;
    ctn_msix_purge_fence[port_a] = 1'b1;
    ctn_msix_purge_fence[port_b] = 1'b1;
    @(negedge clk);
    ctn_msix_purge = '0;
    repeat (2) @(posedge clk);

    @(negedge clk);
    egr_msix_retired_seq[port_a] = ing_msix_posted_enq_seq[port_a];
    egr_msix_retired_seq[port_b] = ing_msix_posted_enq_seq[port_b];
    if (sent.size() != 4) fail($sformatf("pair purge: %0d writes queued", sent.size()));
    expected_pops = 0;
    foreach (sent[i]) begin
      if (!model_unmet(sent[i].seq[port_a], base + 10'd1, base + 10'd3) &&
          !model_unmet(sent[i].seq[port_b], base + 10'd100, base + 10'd101)) begin
        kept.push_back(sent[i]);
        expected_pops++;
      end
    end
    dropped = sent.size() - expected_pops;
    if (dropped != 3) fail($sformatf("pair purge: model drops %0d writes", dropped));
    sent = kept;

    pop_percent = 100;
    repeat (20) @(posedge clk);
    if (sent.size() != 0) fail($sformatf("pair purge: %0d writes not delivered", sent.size()));
    if (popped_count - popped_before != expected_pops)
      fail($sformatf("pair purge: %0d writes offered, expected %0d", popped_count - popped_before,
                     expected_pops));
    if (write_drops - drops_before != dropped)
      fail($sformatf("pair purge: %0d drop pulses for %0d writes dropped", write_drops - drops_before,
                     dropped));
    if (slots != int'(MSIX_SLOTS))
      fail($sformatf("pair purge: %0d slots back of %0d", slots, MSIX_SLOTS));
    $display("purge of ports %0d and %0d in one cycle: %0d writes dropped", port_a, port_b, dropped);
    seq_hold = 1'b0;
  endtask

  // A block of the own port purges every posted write toward it, also those that reach their
  // queues after the purge has begun. A write is dropped when its stamp for a peer is unmet at the
  // purge or at any later cycle until the release, and the stamp for the own port never counts.
  task automatic own_block_phase(kntb_seq_t base);
    localparam int LATE = 3;
    int popped_before;
    int drops_before;
    int dropped;
    bit cancel[$];
    sent_t kept[$];
    popped_before = popped_count;
    drops_before = write_drops;
    seq_hold = 1'b1;
    pop_percent = 0;
    traffic_on = 1'b0;
    @(negedge clk);
    for (int q = 0; q < NUM_PORTS; q++) begin
      ing_msix_posted_enq_seq[q] = base + 10'(9 * q);
      egr_msix_retired_seq[q] = base + 10'(9 * q);
    end
    ing_msix_posted_enq_seq[PORT] = egr_msix_retired_seq[PORT] + 10'd3;

    // one write behind nothing, one behind two writes of port 0
    send_request();
    @(negedge clk);
    ing_msix_posted_enq_seq[0] = ing_msix_posted_enq_seq[0] + 10'd2;
    send_request();

    // unavailable, then purged
    @(negedge clk);
    ctn_msix_unavail = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    ctn_msix_purge[PORT] = 1'b1;
    ctn_msix_purge_fence[PORT] = 1'b0;
    @(negedge clk);
    ctn_msix_purge = '0;
    foreach (sent[i]) begin
      cancel.push_back(1'b0);
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q != PORT && model_unmet(sent[i].seq[q], egr_msix_retired_seq[q], ing_msix_posted_enq_seq[q]))
          cancel[i] = 1'b1;
      end
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    egr_msix_retired_seq[0] = ing_msix_posted_enq_seq[0];

    // a late write of the last port reaches its queue during the block
    @(negedge clk);
    ing_msix_posted_enq_seq[LATE] = ing_msix_posted_enq_seq[LATE] + 10'd1;
    send_request();
    cancel.push_back(model_unmet(sent[sent.size()-1].seq[LATE], egr_msix_retired_seq[LATE],
                                 ing_msix_posted_enq_seq[LATE]));
    repeat (4) @(posedge clk);
    @(negedge clk);
    egr_msix_retired_seq[LATE] = ing_msix_posted_enq_seq[LATE];

    // after the release a write waits for its stamp as usual
    @(negedge clk);
    ctn_msix_unavail = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    ing_msix_posted_enq_seq[0] = ing_msix_posted_enq_seq[0] + 10'd1;
    send_request();
    cancel.push_back(1'b0);
    repeat (4) @(posedge clk);
    @(negedge clk);
    egr_msix_retired_seq[0] = ing_msix_posted_enq_seq[0];

    if (sent.size() != 4) fail($sformatf("own block phase: %0d writes queued", sent.size()));
    dropped = 0;
    foreach (sent[i]) begin
      if (cancel[i]) begin
        dropped++;
      end else begin
        kept.push_back(sent[i]);
      end
    end
    if (dropped != 2) fail($sformatf("own block phase: model drops %0d writes", dropped));
    sent = kept;

    pop_percent = 100;
    repeat (20) @(posedge clk);
    if (sent.size() != 0) fail($sformatf("own block phase: %0d writes not delivered", sent.size()));
    if (popped_count - popped_before != 4 - dropped)
      fail($sformatf("own block phase: %0d writes offered, expected %0d", popped_count - popped_before,
                     4 - dropped));
    if (write_drops - drops_before != dropped)
      fail($sformatf("own block phase: %0d drop pulses for %0d writes dropped", write_drops - drops_before,
                     dropped));
    if (slots != int'(MSIX_SLOTS))
      fail($sformatf("own block phase: %0d slots back of %0d", slots, MSIX_SLOTS));
    $display("block of the own port: %0d writes dropped", dropped);
    seq_hold = 1'b0;
  endtask

  task automatic run_phase(string name, int requests, int send_rate, int pop_rate);
    int target = sent_count + requests;
    send_percent = send_rate;
    pop_percent  = pop_rate;
    traffic_on   = 1'b1;
    while (sent_count < target) @(posedge clk);
    traffic_on  = 1'b0;
    pop_percent = 100;
    repeat (40) @(posedge clk);
    if (sent.size() != 0) fail($sformatf("%s: %0d requests not delivered", name, sent.size()));
    if (slots != int'(MSIX_SLOTS))
      fail($sformatf("%s: %0d slots back of %0d", name, slots, MSIX_SLOTS));
    $display("%s checked, %0d requests", name, requests);
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    traffic_on = 1'b0;
    sent_count = 0;
    popped_count = 0;
    credits_seen = 0;
    ctl_msix_port_cfg = '0;
    ctl_msix_port_cfg.bdf = 16'h2A10;
    regs_msix_req = '0;
    ctn_msix_fenced = 1'b0;
    ctn_msix_unavail = 1'b0;
    ctn_msix_purge = '0;
    ctn_msix_purge_fence = '0;
    egr_msix_retired_seq = '0;
    send_now = 1'b0;
    seq_hold = 1'b0;
    fence_seen = 1'b0;
    fenced_offers = 0;
    write_drops = 0;
    for (int q = 0; q < NUM_PORTS; q++) ing_msix_posted_enq_seq[q] = 10'(1000 + 7 * q);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase("back to back", REQUESTS, 100, 100);
    run_phase("slow egress", REQUESTS, 100, 20);
    run_phase("random", REQUESTS, 40, 50);
    fence_phase();
    run_phase("after fence", 200, 100, 100);
    purge_phase(1, 10'd500);
    run_phase("after purge", 200, 100, 100);
    purge_phase(PORT, 10'd1022);
    run_phase("after own purge", 200, 100, 100);
    purge_pair_phase(0, 3, 10'd700);
    run_phase("after pair purge", 200, 100, 100);
    purge_phase(3, 10'd300, 1'b0);
    run_phase("after block purge", 200, 100, 100);
    own_block_phase(10'd1019);
    run_phase("after own block", 200, 100, 100);

    // reset in mid-traffic, then a request in the first cycle after it
    send_percent = 100;
    pop_percent  = 30;
    traffic_on   = 1'b1;
    repeat (57) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (msix_egr_valid !== 1'b0 || msix_regs_credit !== 1'b0) fail("outputs active in reset");
    @(negedge clk);
    rst_n = 1'b1;
    run_phase("after reset", 200, 100, 100);

    if (popped_count == 0) fail("nothing was popped");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #1ms;
    $display("TEST FAILED (timeout)");
    $fatal(1);
  end

endmodule

module kntb_local_tb;
  import kntb_pkg::*;

  localparam int unsigned PORT = 2;
  localparam int unsigned NUM_REQUESTS = 4000;
  localparam int unsigned MAX_CYCLES = 200000;

  logic clk;
  logic rst_n;
  kntb_port_cfg_t ctl_local_port_cfg;
  logic [NUM_CLASSES-1:0] cbuf_local_voq_nonempty;
  logic local_cbuf_pop_valid;
  kntb_class_e local_cbuf_pop_class;
  logic cbuf_local_pop_credit;
  logic cbuf_local_desc_valid;
  logic cbuf_local_desc_empty;
  kntb_desc_idx_t cbuf_local_desc_idx;
  kntb_desc_t cbuf_local_desc;
  logic local_cbuf_free_valid;
  kntb_desc_idx_t local_cbuf_free_idx;
  logic local_cbuf_free_answer;
  kntb_seq_t [NUM_PORTS-1:0] ing_local_posted_enq_seq;
  logic local_regs_req_valid;
  logic regs_local_req_credit;
  int regs_slots_used;
  kntb_bar0_req_t local_regs_req;
  logic regs_local_rsp_valid;
  kntb_bar0_rsp_t regs_local_rsp;
  logic local_egr_valid;
  kntb_internal_tlp_t local_egr_tlp;
  logic local_egr_read;
  logic local_egr_stand_in;
  logic egr_local_pop;
  logic msix_local_waiting;
  logic ctn_local_fenced;
  logic ctn_local_unavail;
  logic [NUM_PORTS-1:0] ctn_local_purge;
  logic [NUM_PORTS-1:0] ctn_local_purge_fence;
  logic [NUM_PORTS-1:0] purge_fence_pending;
  logic local_regs_bar0_drop;
  kntb_seq_t [NUM_PORTS-1:0] egr_local_retired_seq;
  logic [NUM_PORTS-1:0] local_ctn_purge_done;
  logic local_regs_read_drop;

  kntb_local #(
      .PORT(PORT)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctl_local_port_cfg        (ctl_local_port_cfg),
      .local_cbuf_pop_valid      (local_cbuf_pop_valid),
      .local_cbuf_pop_class      (local_cbuf_pop_class),
      .cbuf_local_pop_credit     (cbuf_local_pop_credit),
      .cbuf_local_voq_nonempty   (cbuf_local_voq_nonempty),
      .cbuf_local_desc_valid     (cbuf_local_desc_valid),
      .cbuf_local_desc_empty     (cbuf_local_desc_empty),
      .cbuf_local_desc_idx       (cbuf_local_desc_idx),
      .cbuf_local_desc           (cbuf_local_desc),
      .local_cbuf_free_valid     (local_cbuf_free_valid),
      .local_cbuf_free_idx       (local_cbuf_free_idx),
      .local_cbuf_free_answer    (local_cbuf_free_answer),
      .ing_local_posted_enq_seq  (ing_local_posted_enq_seq),
      .local_regs_req_valid      (local_regs_req_valid),
      .regs_local_req_credit     (regs_local_req_credit),
      .local_regs_req            (local_regs_req),
      .regs_local_rsp_valid      (regs_local_rsp_valid),
      .regs_local_rsp            (regs_local_rsp),
      .local_egr_valid           (local_egr_valid),
      .local_egr_tlp             (local_egr_tlp),
      .local_egr_read            (local_egr_read),
      .local_egr_stand_in        (local_egr_stand_in),
      .egr_local_pop             (egr_local_pop),
      .msix_local_waiting        (msix_local_waiting),
      .ctn_local_fenced          (ctn_local_fenced),
      .ctn_local_unavail         (ctn_local_unavail),
      .ctn_local_purge           (ctn_local_purge),
      .ctn_local_purge_fence     (ctn_local_purge_fence),
      .egr_local_retired_seq     (egr_local_retired_seq),
      .local_ctn_purge_done      (local_ctn_purge_done),
      .local_regs_read_drop      (local_regs_read_drop),
      .local_regs_bar0_drop      (local_regs_bar0_drop)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  typedef enum int {
    OWN_NONE,
    OWN_QUEUED,
    OWN_POPPED,
    OWN_DONE
  } own_e;

  typedef struct {
    kntb_desc_idx_t idx;
    kntb_desc_t desc;
    int due;
    bit empty;
  } queued_t;

  typedef struct {
    kntb_desc_idx_t idx;
    kntb_tlp_hdr_t hdr;
    logic [63:0] data;
    int ready_cycle;
    bit read;
    bit stand_in;
    int stand_in_port;
  } answer_t;

  typedef struct {
    kntb_bar0_rsp_t rsp;
    int due;
  } rsp_t;

  // a purge as the unit sees it, with the window of its port in that cycle
  typedef struct {
    int cycle;
    int port;
    bit fence;
    kntb_seq_t retired;
    kntb_seq_t enqueued;
  } purge_t;

  own_e owner[256];
  queued_t local_queue[$];
  queued_t returns[$];
  kntb_desc_t bar0_expected[$];
  kntb_desc_idx_t bar0_expected_idx[$];
  answer_t answers[$];
  answer_t read_answers[$];
  rsp_t responses[$];
  kntb_seq_t [NUM_PORTS-1:0] seq_history[$];
  kntb_seq_t [NUM_PORTS-1:0] retired_history[$];
  logic [NUM_PORTS-1:0] retire_frozen;
  int stand_in_pops;
  int stand_in_passes;
  int interrupt_passes;
  bit interrupt_random;
  int cycle_count;
  int errors;
  int created;
  int freed;
  int reg_writes;
  int reg_reads;
  int rejects;
  int last_return_due;
  int last_rsp_due;
  int pending_write_free[$];
  int popped_answers[$];
  int free_allowed[$];
  int pop_slots_used;
  bit credit_due;
  bit hint_history[$];
  int empty_answers;
  purge_t purges[$];
  logic [NUM_PORTS-1:0] purge_pending;
  int port_purges_sent[NUM_PORTS];
  int port_purge_dones[NUM_PORTS];
  int port_purge_open[NUM_PORTS];
  int port_done_cycle[NUM_PORTS];
  logic [NUM_PORTS-1:0] extra_purge;
  int read_drops;
  int bar0_drops;
  int expected_bar0_drops;
  int purges_sent;
  int purge_dones;
  int marked_answers;
  bit purging;
  bit egress_hold;
  bit own_purge;
  int rsp_delay;
  bit fence_seen;
  int fence_frees;
  int fence_dones;
  int fence_rise_cycle;
  int fence_purge_cycle;
  int block_purge_cycle;
  int expected_read_drops;
  int late_offers;
  bit block_seen;
  bit block_offer_check;
  int block_frees;
  int block_offers;

  function automatic void error(string message);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  // completion fields from the request, as the base specification gives them
  function automatic void read_extent(input kntb_desc_t desc, output int byte_count,
                                      output int lower_addr);
    int length;
    int low;
    int high;
    if (!(desc.tlp_type inside {TLP_MRD, TLP_MRDLK})) begin
      byte_count = 4;
      lower_addr = 0;
      return;
    end
    length = desc.length == 0 ? 1024 : int'(desc.length);
    low = 0;
    while (low < 4 && !desc.first_be[low]) low++;
    if (low == 4) low = 0;
    if (length == 1) begin
      high = 3;
      while (high >= 0 && !desc.first_be[high]) high--;
      byte_count = (desc.first_be == 0) ? 1 : high - low + 1;
    end else begin
      high = 3;
      while (high >= 0 && !desc.last_be[high]) high--;
      byte_count = length * 4 - low - (3 - high);
    end
    lower_addr = int'({desc.addr[6:2], 2'b00}) + low;
  endfunction

  function automatic kntb_tlp_hdr_t completion(kntb_desc_t desc, kntb_cpl_status_e status,
                                               bit with_data);
    kntb_tlp_hdr_t hdr;
    int byte_count;
    int lower_addr;
    read_extent(desc, byte_count, lower_addr);
    hdr = '0;
    hdr.tlp_type = with_data ? TLP_CPLD : TLP_CPL;
    hdr.requester_id = desc.requester_id;
    hdr.tag = desc.tag;
    hdr.length = with_data ? desc.length : '0;
    hdr.attr = desc.attr;
    hdr.tc = desc.tc;
    hdr.completer_id = ctl_local_port_cfg.bdf;
    hdr.cpl_status = status;
    hdr.byte_count = 13'(byte_count);
    hdr.lower_addr = 7'(lower_addr);
    return hdr;
  endfunction

  function automatic kntb_desc_t random_desc();
    kntb_desc_t desc;
    desc = '0;
    desc.requester_id = 16'($urandom);
    desc.tag = 10'($urandom);
    desc.attr = 3'($urandom);
    desc.tc = 3'($urandom);
    desc.addr = 62'({$urandom, $urandom});
    desc.first_be = 4'($urandom_range(1, 15));
    desc.stamp = 10'($urandom);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: begin
        desc.local_kind = LOCAL_BAR0;
        desc.tlp_type = TLP_MWR;
        desc.length = 10'($urandom_range(1, 2));
        desc.cells = 72'({$urandom, $urandom, $urandom});
      end
      4, 5, 6: begin
        desc.local_kind = LOCAL_BAR0;
        desc.tlp_type = TLP_MRD;
        desc.length = 10'($urandom_range(1, 2));
        if ($urandom_range(0, 3) == 0) desc.first_be = 4'b0000;
      end
      7: begin
        desc.local_kind = LOCAL_REJECT_CA;
        desc.tlp_type = TLP_MRD;
        desc.length = 10'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(3, 64));
        // a read toward an unavailable peer, or a bad bar0 access of the own host
        if ($urandom_range(0, 2) != 0) begin
          desc.peer_valid = 1'b1;
          desc.peer_port = PORT_W'((PORT + $urandom_range(1, NUM_PORTS - 1)) % NUM_PORTS);
        end
      end
      default: begin
        desc.local_kind = LOCAL_REJECT_UR;
        case ($urandom_range(
            0, 3
        ))
          0: desc.tlp_type = TLP_IORD;
          1: desc.tlp_type = TLP_CFGRD;
          2: desc.tlp_type = TLP_MRDLK;
          default: desc.tlp_type = TLP_MRD;
        endcase
        desc.length = 10'($urandom_range(1, 32));
      end
    endcase
    if (desc.length == 1) desc.last_be = '0;
    else desc.last_be = 4'($urandom_range(1, 15));
    return desc;
  endfunction

  function automatic bit window_unmet(input kntb_seq_t stamp, input kntb_seq_t retired,
                                      input kntb_seq_t enqueued);
    kntb_seq_t ahead;
    ahead = stamp - retired;
    return ahead != 0 && ahead <= kntb_seq_t'(enqueued - retired);
  endfunction

  function automatic bit all_met(input logic [NUM_PORTS-1:0][SEQ_W-1:0] stamp);
    for (int q = 0; q < NUM_PORTS; q++)
    if (window_unmet(stamp[q], egr_local_retired_seq[q], ing_local_posted_enq_seq[q])) return 0;
    return 1;
  endfunction

  // a purge at or after the build cycle that found the stamp of its port unmet
  function automatic bit marked_after(input int built, input logic [NUM_PORTS-1:0][SEQ_W-1:0] stamp);
    foreach (purges[i]) begin
      if (purges[i].cycle >= built && purges[i].fence &&
          window_unmet(stamp[purges[i].port], purges[i].retired, purges[i].enqueued))
        return 1;
    end
    return 0;
  endfunction

  // host side: new local descriptors
  task automatic create_desc();
    int idx;
    queued_t item;
    idx = $urandom_range(0, 255);
    for (
        int tries = 0; tries < 256 && owner[idx] != OWN_NONE && owner[idx] != OWN_DONE; tries++
    ) begin
      idx = (idx + 1) % 256;
    end
    if (owner[idx] != OWN_NONE && owner[idx] != OWN_DONE) return;
    owner[idx] = OWN_QUEUED;
    item.idx   = kntb_desc_idx_t'(idx);
    item.desc  = random_desc();
    item.due   = 0;
    item.empty = 1'b0;
    local_queue.push_back(item);
    created++;
  endtask

  task automatic cycle();
    @(negedge clk);
    if (fence_seen && local_egr_valid) error("internal tlp offered while the own port is fenced");
    if (block_offer_check && local_egr_valid) block_offers++;
    if (fence_seen && local_regs_req_valid && cycle_count > fence_rise_cycle + 1) begin
      error("register access sent while the own port is fenced");
    end
    cbuf_local_desc_valid = 1'b0;
    cbuf_local_desc_empty = 1'b0;
    regs_local_rsp_valid  = 1'b0;
    cbuf_local_pop_credit = credit_due;
    credit_due = 1'b0;

    // descriptor answers, in pop order
    if (returns.size() > 0 && returns[0].due <= cycle_count) begin
      queued_t item;
      item = returns.pop_front();
      cbuf_local_desc_valid = 1'b1;
      cbuf_local_desc_empty = item.empty;
      cbuf_local_desc_idx = item.idx;
      cbuf_local_desc = item.desc;
      if (item.empty) begin
        empty_answers++;
      end else if (item.desc.local_kind == LOCAL_BAR0) begin
        bar0_expected.push_back(item.desc);
        bar0_expected_idx.push_back(item.idx);
        if (item.desc.tlp_type == TLP_MRD) begin
          answer_t answer;
          answer.idx = item.idx;
          answer.hdr = completion(item.desc, CPL_SC, 1'b1);
          answer.data = '0;
          answer.ready_cycle = -1;
          answer.read = 1'b1;
          answer.stand_in = 1'b0;
          answer.stand_in_port = 0;
          answers.push_back(answer);
        end
      end else begin
        answer_t answer;
        answer.idx = item.idx;
        answer.hdr =
            completion(item.desc, item.desc.local_kind == LOCAL_REJECT_CA ? CPL_CA : CPL_UR, 1'b0);
        answer.data = '0;
        answer.ready_cycle = cycle_count;
        answer.read = 1'b0;
        answer.stand_in = item.desc.local_kind == LOCAL_REJECT_CA && item.desc.peer_valid;
        answer.stand_in_port = int'(item.desc.peer_port);
        answers.push_back(answer);
        rejects++;
      end
    end

    // register responses, in order
    if (responses.size() > 0 && responses[0].due <= cycle_count) begin
      rsp_t item;
      item = responses.pop_front();
      regs_local_rsp_valid = 1'b1;
      regs_local_rsp = item.rsp;
      foreach (answers[i]) begin
        if (answers[i].hdr.tlp_type == TLP_CPLD && answers[i].ready_cycle < 0) begin
          answers[i].ready_cycle = cycle_count;
          answers[i].data = item.rsp.data;
          if (item.rsp.error) begin
            answers[i].hdr.tlp_type = TLP_CPL;
            answers[i].hdr.length = '0;
            answers[i].hdr.cpl_status = CPL_CA;
          end
          break;
        end
      end
    end

    // the hint trails the queue by a few cycles, so some pops find it empty
    hint_history.push_back(local_queue.size() > 0);
    if (hint_history.size() > 3) void'(hint_history.pop_front());
    cbuf_local_voq_nonempty = '0;
    cbuf_local_voq_nonempty[LOCAL_QUEUE_CLASS] = hint_history[0];
    cbuf_local_voq_nonempty[CLS_CPL] = 1'($urandom);
    regs_local_req_credit = regs_slots_used > 0 && $urandom_range(0, 9) < 6;
    if (regs_local_req_credit) regs_slots_used--;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if ($urandom_range(0, 9) == 0)
        ing_local_posted_enq_seq[q] = ing_local_posted_enq_seq[q] + 1'b1;
      if (egr_local_retired_seq[q] != ing_local_posted_enq_seq[q] && !retire_frozen[q] &&
          $urandom_range(0, 5) == 0)
        egr_local_retired_seq[q] = egr_local_retired_seq[q] + 1'b1;
    end
    seq_history.push_back(ing_local_posted_enq_seq);
    retired_history.push_back(egr_local_retired_seq);

    // interrupt writes wait at the egress in bursts
    if (interrupt_random && $urandom_range(0, 19) == 0) msix_local_waiting = !msix_local_waiting;

    // the egress takes only a tlp whose stamps are all met in this cycle, and no completion but
    // a stand-in CA while an interrupt write waits
    egr_local_pop = local_egr_valid && !egress_hold && $urandom_range(0, 9) < 5 &&
        all_met(local_egr_tlp.stamp) && (!msix_local_waiting || local_egr_stand_in);

    // a purge reaches the unit's register in the cycle after it is driven; two
    // ports may be purged in one cycle, and another port while the own one drains
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (purge_pending[port]) begin
        purge_t purge;
        purge.cycle = cycle_count;
        purge.port = port;
        purge.fence = purge_fence_pending[port];
        purge.retired = egr_local_retired_seq[port];
        purge.enqueued = ing_local_posted_enq_seq[port];
        purges.push_back(purge);
      end
    end
    ctn_local_purge = '0;
    if (own_purge) begin
      ctn_local_purge[PORT] = 1'b1;
      own_purge = 1'b0;
    end
    ctn_local_purge |= extra_purge;
    extra_purge = '0;
    if (purging && $urandom_range(0, 29) == 0) begin
      ctn_local_purge[$urandom_range(0, NUM_PORTS - 1)] = 1'b1;
      if ($urandom_range(0, 2) == 0) ctn_local_purge[$urandom_range(0, NUM_PORTS - 1)] = 1'b1;
    end
    // a port is purged again only after its last purge was answered
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ctn_local_purge[port] && port_purge_open[port] != 0) ctn_local_purge[port] = 1'b0;
      if (ctn_local_purge[port]) begin
        purges_sent++;
        port_purges_sent[port]++;
        port_purge_open[port] = 1;
      end
    end
    purge_pending = ctn_local_purge;
    // a block purge must mark nothing, so about half the random purges are blocks
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ctn_local_purge[port]) ctn_local_purge_fence[port] = (port == PORT) ? ctn_local_fenced :
          1'($urandom_range(0, 1));
    end
    purge_fence_pending = ctn_local_purge_fence;

    @(posedge clk);
    #0;

    // pops wait in the buffer's slots and are granted one per cycle at most;
    // a request arriving now is granted from the next cycle on
    if (pop_slots_used > 0 && $urandom_range(0, 9) < 7) begin
      queued_t item;
      pop_slots_used--;
      credit_due = 1'b1;
      if (local_queue.size() > 0) begin
        item = local_queue.pop_front();
        owner[item.idx] = OWN_POPPED;
      end else begin
        item.idx = kntb_desc_idx_t'($urandom);
        item.desc = kntb_desc_t'({8{$urandom}});
        item.empty = 1'b1;
      end
      last_return_due = cycle_count + $urandom_range(2, 4) > last_return_due ?
          cycle_count + $urandom_range(2, 4) : last_return_due;
      item.due = last_return_due;
      returns.push_back(item);
    end
    if (local_cbuf_pop_valid) begin
      if (local_cbuf_pop_class != LOCAL_QUEUE_CLASS) error("pop of another class");
      if (pop_slots_used == CBUF_POP_SLOTS) error("pop slots overrun");
      pop_slots_used++;
    end

    // register accesses
    if (local_regs_req_valid) begin
      kntb_desc_t desc;
      kntb_bar0_req_t want;
      int idx;
      regs_slots_used++;
      if (regs_slots_used > int'(REGS_BAR0_SLOTS)) error("more register requests than slots");
      if (bar0_expected.size() == 0) begin
        error("register access with no bar0 descriptor");
      end else begin
        desc = bar0_expected.pop_front();
        idx = int'(bar0_expected_idx.pop_front());
        want.write = desc.tlp_type == TLP_MWR;
        want.offset = desc.addr[15:2];
        want.two_dw = desc.length == 2;
        want.first_be = desc.first_be;
        want.last_be = desc.last_be;
        want.data = 64'(desc.cells);
        if (local_regs_req !== want)
          error($sformatf("register access %p, expected %p", local_regs_req, want));
        if (want.write) begin
          reg_writes++;
          pending_write_free.push_back(idx);
        end else begin
          rsp_t rsp;
          reg_reads++;
          rsp.rsp.error = $urandom_range(0, 9) == 0;
          rsp.rsp.data = {$urandom, $urandom};
          last_rsp_due = cycle_count + rsp_delay > last_rsp_due ?
              cycle_count + rsp_delay : last_rsp_due;
          if (rsp_delay == 0) begin
            last_rsp_due = cycle_count + $urandom_range(1, 5) > last_rsp_due ?
                cycle_count + $urandom_range(1, 5) : last_rsp_due;
          end
          rsp.due = last_rsp_due;
          responses.push_back(rsp);
        end
      end
    end

    // internal tlps in build order, but a stand-in completer abort may pass the others
    if (egr_local_pop) begin
      int first_built;
      int first_stand_in;
      int taken;
      first_built = -1;
      first_stand_in = -1;
      foreach (answers[i]) begin
        if (answers[i].stand_in && first_stand_in < 0) first_stand_in = i;
        if (!answers[i].stand_in && first_built < 0) first_built = i;
      end
      if (first_stand_in >= 0 && local_egr_tlp.hdr === answers[first_stand_in].hdr) begin
        taken = first_stand_in;
        if (first_built >= 0 && first_built < first_stand_in) begin
          stand_in_passes++;
          if (msix_local_waiting) interrupt_passes++;
        end
      end else begin
        taken = first_built;
      end
      if (taken < 0 || answers[taken].ready_cycle < 0) begin
        error("internal tlp with no answer due");
      end else begin
        answer_t answer;
        bit stamp_seen;
        int marks;
        int builds;
        answer = answers[taken];
        answers.delete(taken);
        if (local_egr_read !== answer.read) error("register-read flag of the internal tlp is wrong");
        if (local_egr_stand_in !== answer.stand_in) error("stand-in flag of the internal tlp is wrong");

        // a register-read completion built before a purge that found its stamp
        // unmet leaves as a completer abort without data; where the build cycle
        // is not known exactly, both outcomes are taken
        marks  = 0;
        builds = 0;
        for (int t = answer.ready_cycle; t <= cycle_count; t++) begin
          if (seq_history[t] == local_egr_tlp.stamp) begin
            builds++;
            marks += int'(marked_after(t, local_egr_tlp.stamp));
          end
        end
        if (answer.hdr.tlp_type == TLP_CPLD && marks != 0) begin
          kntb_tlp_hdr_t aborted;
          aborted = answer.hdr;
          aborted.tlp_type = TLP_CPL;
          aborted.length = '0;
          aborted.cpl_status = CPL_CA;
          if (local_egr_tlp.hdr === aborted && local_egr_tlp.data === '0) begin
            marked_answers++;
          end else if (marks == builds || local_egr_tlp.hdr !== answer.hdr) begin
            error($sformatf("internal header %p, expected the abort %p", local_egr_tlp.hdr, aborted));
          end
        end else if (local_egr_tlp.hdr !== answer.hdr) begin
          error($sformatf("internal header %p, expected %p", local_egr_tlp.hdr, answer.hdr));
        end
        if (local_egr_tlp.hdr.tlp_type == TLP_CPLD && local_egr_tlp.data !== answer.data) begin
          error("internal data mismatch");
        end
        // a completer abort standing in for peer x follows the posted writes of x queued when it
        // was built, and no write of another peer
        stamp_seen = 1'b0;
        for (int t = answer.ready_cycle; t <= cycle_count; t++) begin
          if (!answer.stand_in) begin
            if (seq_history[t] == local_egr_tlp.stamp) stamp_seen = 1'b1;
          end else if (seq_history[t][answer.stand_in_port] ==
                       local_egr_tlp.stamp[answer.stand_in_port]) begin
            bit others_met;
            others_met = 1'b1;
            for (int q = 0; q < NUM_PORTS; q++) begin
              if (q != PORT && q != answer.stand_in_port &&
                  window_unmet(local_egr_tlp.stamp[q], retired_history[t][q], seq_history[t][q]))
                others_met = 1'b0;
            end
            if (others_met) stamp_seen = 1'b1;
          end
        end
        if (!stamp_seen)
          error($sformatf("stamp %p not seen while the answer was built", local_egr_tlp.stamp));
        if (answer.stand_in) stand_in_pops++;
        popped_answers.push_back(int'(answer.idx));
      end
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (local_ctn_purge_done[port]) begin
        if (port_purge_open[port] == 0) error($sformatf("done for port %0d with no purge open", port));
        port_purge_open[port] = 0;
        port_purge_dones[port]++;
        port_done_cycle[port] = cycle_count;
        purge_dones++;
        if (fence_seen && port == PORT) fence_dones++;
      end
    end
    if (local_regs_read_drop) read_drops++;
    if (local_regs_bar0_drop) bar0_drops++;

    // frees
    if (local_cbuf_free_valid) begin
      int idx;
      int found;
      if (local_cbuf_free_answer) error("descriptor answered instead of freed");
      idx   = int'(local_cbuf_free_idx);
      found = -1;
      foreach (free_allowed[i]) if (free_allowed[i] == idx) found = i;
      if (found < 0 && fence_seen && owner[idx] == OWN_POPPED) begin
        owner[idx] = OWN_DONE;
        freed++;
        fence_frees++;
      end else if (found < 0 && block_seen && owner[idx] == OWN_POPPED) begin
        owner[idx] = OWN_DONE;
        freed++;
        block_frees++;
      end else if (found < 0) begin
        error($sformatf("free of descriptor %0d that is not done", idx));
      end else begin
        free_allowed.delete(found);
        owner[idx] = OWN_DONE;
        freed++;
      end
    end
    free_allowed = {free_allowed, pending_write_free, popped_answers};
    pending_write_free = {};
    popped_answers = {};
    fence_seen = ctn_local_fenced;
    cycle_count++;
  endtask

  // Completer aborts standing in for one peer leave while every other peer keeps posted writes
  // outstanding toward the own port, and a reject and a register read built behind them wait.
  task automatic stand_in_case();
    kntb_desc_t desc;
    queued_t item;
    int idx;
    int peer;
    int start_pops;
    int start_cycle;
    int stand_ins;

    egress_hold = 1'b0;
    for (int round = 0; round < 2; round++) begin
      peer = (PORT + 1 + 2 * round) % NUM_PORTS;
      retire_frozen = '0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q != PORT && q != peer) begin
          retire_frozen[q] = 1'b1;
          ing_local_posted_enq_seq[q] = ing_local_posted_enq_seq[q] + kntb_seq_t'(4);
        end
      end
      start_pops = stand_in_pops;
      start_cycle = cycle_count;
      stand_ins = 5;
      for (int n = 0; n < stand_ins + 2; n++) begin
        idx = 40 + n;
        desc = random_desc();
        desc.tlp_type = TLP_MRD;
        desc.length = 10'(4 + n);
        desc.last_be = 4'hf;
        desc.peer_valid = 1'b0;
        desc.peer_port = '0;
        if (n < stand_ins) begin
          desc.local_kind = LOCAL_REJECT_CA;
          desc.peer_valid = 1'b1;
          desc.peer_port = PORT_W'(peer);
        end else begin
          desc.local_kind = n == stand_ins ? LOCAL_REJECT_UR : LOCAL_BAR0;
          desc.length = n == stand_ins ? desc.length : 10'd1;
          desc.last_be = n == stand_ins ? desc.last_be : 4'h0;
        end
        owner[idx] = OWN_QUEUED;
        item.idx = kntb_desc_idx_t'(idx);
        item.desc = desc;
        item.due = 0;
        item.empty = 1'b0;
        local_queue.push_back(item);
        created++;
      end
      while (stand_in_pops - start_pops < stand_ins && cycle_count < start_cycle + 400) cycle();
      $display("stand-in case, peer %0d: %0d of %0d completer aborts left in %0d cycles", peer,
               stand_in_pops - start_pops, stand_ins, cycle_count - start_cycle);
      if (stand_in_pops - start_pops != stand_ins) begin
        error($sformatf("completer aborts for peer %0d held by the posted writes of other peers",
                        peer));
      end

      // the reject and the register read still wait for the writes of the other peers
      repeat (100) cycle();
      if (answers.size() != 2 || !local_egr_valid) begin
        error("a reject or register read left before the posted writes it follows");
      end
      retire_frozen = '0;
      while (freed < created && cycle_count < start_cycle + 2000) cycle();
      if (freed != created) error("stand-in case did not drain");
    end
  endtask

  // A register read waits for the posted writes of every other peer, and a completer abort for a
  // peer whose writes have all left is built behind it. The abort must leave first.
  task automatic stand_in_pass_case();
    kntb_desc_t desc;
    queued_t item;
    int peer;
    int start_pops;
    int start_cycle;

    egress_hold = 1'b0;
    peer = (PORT + 3) % NUM_PORTS;
    retire_frozen = '0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q != PORT && q != peer) begin
        retire_frozen[q] = 1'b1;
        ing_local_posted_enq_seq[q] = ing_local_posted_enq_seq[q] + kntb_seq_t'(3);
      end
    end
    for (int n = 0; n < 2; n++) begin
      desc = random_desc();
      desc.tlp_type = TLP_MRD;
      desc.peer_valid = 1'b0;
      desc.peer_port = '0;
      if (n == 0) begin
        desc.local_kind = LOCAL_BAR0;
        desc.length = 10'd1;
        desc.last_be = 4'h0;
      end else begin
        desc.local_kind = LOCAL_REJECT_CA;
        desc.length = 10'd8;
        desc.last_be = 4'hf;
        desc.peer_valid = 1'b1;
        desc.peer_port = PORT_W'(peer);
      end
      owner[60+n] = OWN_QUEUED;
      item.idx = kntb_desc_idx_t'(60 + n);
      item.desc = desc;
      item.due = 0;
      item.empty = 1'b0;
      local_queue.push_back(item);
      created++;
    end

    start_pops = stand_in_pops;
    start_cycle = cycle_count;
    while (stand_in_pops == start_pops && cycle_count < start_cycle + 400) cycle();
    $display("stand-in pass case: completer abort left %0d cycles after its request, %0d answers behind",
             cycle_count - start_cycle, answers.size());
    if (stand_in_pops == start_pops)
      error("a completer abort waited behind a register-read completion with an unmet stamp");
    else if (answers.size() != 1 || !answers[0].read)
      error("the register-read completion left before the posted writes it follows");
    retire_frozen = '0;
    while (freed < created && cycle_count < start_cycle + 2000) cycle();
    if (freed != created) error("stand-in pass case did not drain");
  endtask

  // An interrupt write waits at the egress, which then holds every completion but a stand-in CA.
  // Completer aborts built behind a register-read completion whose stamps are met must leave while
  // the write waits, and the register-read completion only once it has left.
  task automatic interrupt_case();
    kntb_desc_t desc;
    queued_t item;
    int peer;
    int start_pops;
    int start_cycle;
    int stand_ins;

    egress_hold = 1'b0;
    retire_frozen = '0;
    interrupt_random = 1'b0;
    msix_local_waiting = 1'b1;
    peer = (PORT + 1) % NUM_PORTS;
    stand_ins = 4;
    for (int n = 0; n <= stand_ins; n++) begin
      desc = random_desc();
      desc.tlp_type = TLP_MRD;
      desc.peer_valid = 1'b0;
      desc.peer_port = '0;
      if (n == 0) begin
        desc.local_kind = LOCAL_BAR0;
        desc.length = 10'd1;
        desc.last_be = 4'h0;
      end else begin
        desc.local_kind = LOCAL_REJECT_CA;
        desc.length = 10'(8 + n);
        desc.last_be = 4'hf;
        desc.peer_valid = 1'b1;
        desc.peer_port = PORT_W'(peer);
      end
      owner[64+n] = OWN_QUEUED;
      item.idx = kntb_desc_idx_t'(64 + n);
      item.desc = desc;
      item.due = 0;
      item.empty = 1'b0;
      local_queue.push_back(item);
      created++;
    end

    start_pops = stand_in_pops;
    start_cycle = cycle_count;
    while (stand_in_pops - start_pops < stand_ins && cycle_count < start_cycle + 400) cycle();
    $display("interrupt case: %0d of %0d completer aborts left in %0d cycles, %0d answers behind",
             stand_in_pops - start_pops, stand_ins, cycle_count - start_cycle, answers.size());
    if (stand_in_pops - start_pops != stand_ins) begin
      error("completer aborts held behind a completion that waits for an interrupt write");
    end else if (answers.size() != 1 || !answers[0].read || answers[0].ready_cycle < 0) begin
      error("the register-read completion was not built ahead of the completer aborts");
    end
    repeat (20) cycle();
    if (answers.size() != 1 || !local_egr_valid || local_egr_stand_in) begin
      error("the register-read completion is not offered behind the interrupt write");
    end
    msix_local_waiting = 1'b0;
    while (freed < created && cycle_count < start_cycle + 2000) cycle();
    if (freed != created) error("interrupt case did not drain");
  endtask

  // own port fenced with work at every stage: a completion queued, a register
  // read waiting for its response and requests still in the local queue
  task automatic fence_case();
    int phase_start;
    int descriptors;
    kntb_desc_t desc;
    queued_t item;
    int idx;

    // a block purge of the own port and a purge of another port in one cycle are
    // both answered at once
    if (read_drops != 0) error($sformatf("%0d read drops without a fence", read_drops));
    if (bar0_drops != 0) error($sformatf("%0d BAR0 drops without a fence", bar0_drops));
    own_purge = 1'b1;
    extra_purge[(PORT+1)%NUM_PORTS] = 1'b1;
    block_purge_cycle = cycle_count;
    repeat (4) cycle();
    if (port_done_cycle[PORT] < block_purge_cycle || port_done_cycle[PORT] > block_purge_cycle + 3 ||
        port_done_cycle[(PORT+1)%NUM_PORTS] != port_done_cycle[PORT]) begin
      error("a block purge next to another purge was not answered at once");
    end

    egress_hold = 1'b1;
    rsp_delay = 60;
    phase_start = created;
    expected_read_drops = 0;
    for (int n = 0; n < 5; n++) begin
      idx = 16 + n;
      desc = random_desc();
      desc.local_kind = n < 3 ? LOCAL_REJECT_CA : LOCAL_BAR0;
      desc.tlp_type = TLP_MRD;
      desc.length = n < 3 ? 10'd16 : 10'd1;
      desc.last_be = '0;
      if (desc.local_kind == LOCAL_BAR0) expected_read_drops++;
      owner[idx] = OWN_QUEUED;
      item.idx = kntb_desc_idx_t'(idx);
      item.desc = desc;
      item.due = 0;
      item.empty = 1'b0;
      local_queue.push_back(item);
      created++;
    end
    while ((local_queue.size() != 0 || returns.size() != 0 || !local_egr_valid ||
            responses.size() != 2) && cycle_count < MAX_CYCLES) begin
      cycle();
    end
    if (!local_egr_valid || responses.size() != 2) error("fence case did not reach its start");

    // fence, then the purge of the own port as the sequencer spaces them
    ctn_local_fenced = 1'b1;
    fence_rise_cycle = cycle_count;
    cycle();
    for (int n = 0; n < 3; n++) begin
      idx = 32 + n;
      desc = random_desc();
      if (n == 0) begin
        desc.local_kind = LOCAL_BAR0;
        desc.tlp_type = TLP_MRD;
        desc.length = 10'd1;
        desc.last_be = '0;
      end
      // a request that never reached the register file counts as a bar0 drop only
      if (desc.local_kind == LOCAL_BAR0) expected_bar0_drops++;
      owner[idx] = OWN_QUEUED;
      item.idx = kntb_desc_idx_t'(idx);
      item.desc = desc;
      item.due = 0;
      item.empty = 1'b0;
      local_queue.push_back(item);
      created++;
    end
    repeat (16) cycle();
    // the own fence purge drains while two other ports are purged and answered
    own_purge = 1'b1;
    extra_purge[(PORT+2)%NUM_PORTS] = 1'b1;
    fence_purge_cycle = cycle_count;
    repeat (6) cycle();
    extra_purge[(PORT+3)%NUM_PORTS] = 1'b1;
    repeat (4) cycle();
    if (port_done_cycle[(PORT+2)%NUM_PORTS] < fence_purge_cycle ||
        port_done_cycle[(PORT+2)%NUM_PORTS] > fence_purge_cycle + 3 ||
        port_done_cycle[(PORT+3)%NUM_PORTS] < fence_purge_cycle + 6) begin
      error("a purge of another port waited for the drain of the own port");
    end
    if (fence_dones != 0) error("the own purge was answered with a register read outstanding");
    while (fence_dones == 0 && cycle_count < fence_purge_cycle + 500) cycle();
    if (fence_dones != 1) error("the own purge was not answered while fenced");
    if (responses.size() != 0) error("purge answered before the register read came back");
    descriptors = 0;
    for (int i = 16; i < 35; i++) begin
      if ((i < 21 || i >= 32) && owner[i] != OWN_DONE) descriptors++;
    end
    if (descriptors != 0) error($sformatf("%0d descriptors not freed at the purge done", descriptors));
    $display("fence case: %0d descriptors dropped, done %0d cycles after the purge",
             fence_frees, cycle_count - fence_purge_cycle);
    if (fence_frees != created - phase_start) error("not every request of the fence case was dropped");
    repeat (4) cycle();
    $display("fence case: %0d register-read drops, expected %0d", read_drops, expected_read_drops);
    if (read_drops != expected_read_drops) error("register-read drop pulses do not match the reads dropped");
    $display("fence case: %0d BAR0 drops, expected %0d", bar0_drops, expected_bar0_drops);
    if (bar0_drops != expected_bar0_drops) error("BAR0 drop pulses do not match the requests dropped");

    // release: nothing of the old host may reach the egress
    answers = {};
    bar0_expected = {};
    bar0_expected_idx = {};
    repeat (5) cycle();
    ctn_local_fenced = 1'b0;
    egress_hold = 1'b0;
    rsp_delay = 0;
    late_offers = 0;
    repeat (40) begin
      cycle();
      if (local_egr_valid) late_offers++;
    end
    if (late_offers != 0) error("a dropped completion was offered after the fence fell");
  endtask

  // own port blocked with a stand-in CA, a UR, a CA and two register-read completions waiting toward
  // it, and a register read of the host still in the local queue when the block purge arrives
  task automatic block_case();
    int read_drops_before;
    int bar0_drops_before;
    int descriptors;
    int purge_cycle;
    kntb_desc_t desc;
    queued_t item;
    int idx;

    egress_hold = 1'b1;
    rsp_delay = 30;
    read_drops_before = read_drops;
    bar0_drops_before = bar0_drops;
    block_frees = 0;
    block_offers = 0;
    for (int n = 0; n < 6; n++) begin
      idx = 48 + n;
      desc = random_desc();
      desc.tlp_type = TLP_MRD;
      desc.peer_valid = 1'b0;
      case (n)
        0: begin
          desc.local_kind = LOCAL_REJECT_CA;
          desc.peer_valid = 1'b1;
          desc.peer_port = kntb_port_t'((PORT + 1) % NUM_PORTS);
        end
        1: desc.local_kind = LOCAL_REJECT_UR;
        2: desc.local_kind = LOCAL_REJECT_CA;
        default: begin
          desc.local_kind = LOCAL_BAR0;
          desc.length = 10'd1;
          desc.last_be = '0;
        end
      endcase
      owner[idx] = OWN_QUEUED;
      item.idx = kntb_desc_idx_t'(idx);
      item.desc = desc;
      item.due = 0;
      item.empty = 1'b0;
      if (n < 5) begin
        local_queue.push_back(item);
        created++;
      end
    end
    while ((local_queue.size() != 0 || returns.size() != 0 || !local_egr_valid) &&
           cycle_count < MAX_CYCLES) begin
      cycle();
    end
    if (!local_egr_valid) error("block case did not reach its start");

    // the block rises a settle time ahead of its purge, and the read arrives in between
    ctn_local_unavail = 1'b1;
    block_seen = 1'b1;
    repeat (16) cycle();
    local_queue.push_back(item);
    created++;
    own_purge = 1'b1;
    purge_cycle = cycle_count;
    repeat (2) cycle();
    block_offer_check = 1'b1;
    repeat (2) cycle();
    if (port_done_cycle[PORT] < purge_cycle || port_done_cycle[PORT] > purge_cycle + 3) begin
      error("the block purge of the own port was not answered at once");
    end

    // every completion of the host is dropped, counted once and its descriptor freed
    descriptors = 6;
    while (descriptors != 0 && cycle_count < purge_cycle + 500) begin
      cycle();
      descriptors = 0;
      for (int i = 48; i < 54; i++) if (owner[i] != OWN_DONE) descriptors++;
    end
    repeat (4) cycle();
    $display("block case: %0d descriptors freed, %0d completions counted as dropped, %0d offered",
             block_frees, read_drops - read_drops_before, block_offers);
    if (descriptors != 0) error($sformatf("%0d descriptors of the blocked host not freed", descriptors));
    if (read_drops - read_drops_before != 6) begin
      error($sformatf("%0d completions counted as dropped by the block, expected 6",
                      read_drops - read_drops_before));
    end
    if (bar0_drops != bar0_drops_before) error("a BAR0 request was dropped by the block");
    if (block_offers != 0) error("a completion was offered to the egress while the own port was blocked");
    if (bar0_expected.size() != 0) error("a register read of the blocked host was not executed");

    // release: the dropped completions stay gone
    answers = {};
    block_offer_check = 1'b0;
    ctn_local_unavail = 1'b0;
    egress_hold = 1'b0;
    rsp_delay = 0;
    late_offers = 0;
    repeat (40) begin
      cycle();
      if (local_egr_valid) late_offers++;
    end
    block_seen = 1'b0;
    if (late_offers != 0) error("a completion of the blocked host was offered after the release");
  endtask

  initial begin
    errors = 0;
    created = 0;
    freed = 0;
    reg_writes = 0;
    reg_reads = 0;
    rejects = 0;
    cycle_count = 0;
    last_return_due = 0;
    last_rsp_due = 0;
    for (int i = 0; i < 256; i++) owner[i] = OWN_NONE;
    ctl_local_port_cfg = '0;
    ctl_local_port_cfg.bdf = 16'h5a10;
    cbuf_local_voq_nonempty = '0;
    cbuf_local_pop_credit = 1'b0;
    cbuf_local_desc_empty = 1'b0;
    pop_slots_used = 0;
    credit_due = 1'b0;
    empty_answers = 0;
    cbuf_local_desc_valid = 1'b0;
    cbuf_local_desc_idx = '0;
    cbuf_local_desc = '0;
    ing_local_posted_enq_seq = '0;
    regs_local_req_credit = 1'b0;
    regs_slots_used = 0;
    regs_local_rsp_valid = 1'b0;
    regs_local_rsp = '0;
    egr_local_pop = 1'b0;
    ctn_local_purge = '0;
    egr_local_retired_seq = '0;
    purge_pending = '0;
    extra_purge = '0;
    read_drops = 0;
    bar0_drops = 0;
    expected_bar0_drops = 0;
    ctn_local_purge_fence = '0;
    purge_fence_pending = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_purges_sent[port] = 0;
      port_purge_dones[port] = 0;
      port_purge_open[port] = 0;
      port_done_cycle[port] = -1;
    end
    purges_sent = 0;
    purge_dones = 0;
    marked_answers = 0;
    retire_frozen = '0;
    stand_in_pops = 0;
    stand_in_passes = 0;
    interrupt_passes = 0;
    interrupt_random = 1'b1;
    msix_local_waiting = 1'b0;
    purging = 1'b1;
    egress_hold = 1'b0;
    own_purge = 1'b0;
    rsp_delay = 0;
    ctn_local_fenced = 1'b0;
    ctn_local_unavail = 1'b0;
    block_seen = 1'b0;
    block_offer_check = 1'b0;
    block_frees = 0;
    block_offers = 0;
    fence_seen = 1'b0;
    fence_frees = 0;
    fence_dones = 0;
    fence_rise_cycle = 0;
    fence_purge_cycle = 0;
    late_offers = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (created < NUM_REQUESTS && cycle_count < MAX_CYCLES) begin
      if ($urandom_range(0, 2) != 0) create_desc();
      cycle();
    end
    while (freed < created && cycle_count < MAX_CYCLES) cycle();
    purging = 1'b0;
    interrupt_random = 1'b0;
    msix_local_waiting = 1'b0;
    repeat (10) cycle();
    stand_in_case();
    stand_in_pass_case();
    interrupt_case();
    fence_case();
    block_case();

    // the unit serves the host again after the release
    repeat (200) begin
      if ($urandom_range(0, 2) != 0) create_desc();
      cycle();
    end
    while (freed < created && cycle_count < MAX_CYCLES) cycle();
    repeat (10) cycle();

    if (freed != created) error($sformatf("%0d descriptors created, %0d freed", created, freed));
    if (answers.size() != 0 || bar0_expected.size() != 0 || local_egr_valid) begin
      error("work left after the drain");
    end
    $display("descriptors %0d, register writes %0d, reads %0d, rejects %0d, empty answers %0d",
             created, reg_writes, reg_reads, rejects, empty_answers);
    if (pop_slots_used != 0 || returns.size() != 0) error("pops left unanswered");
    $display("purges %0d, done pulses %0d, register reads aborted by a purge %0d", purges_sent,
             purge_dones, marked_answers);
    if (purge_dones != purges_sent) error("a purge was not answered with one done pulse");
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_purge_dones[port] != port_purges_sent[port]) begin
        error($sformatf("port %0d: %0d purges, %0d done pulses", port, port_purges_sent[port],
                        port_purge_dones[port]));
      end
    end
    if (marked_answers == 0) error("no register-read completion was aborted by a purge");
    $display("completer aborts standing in for a peer %0d, %0d of them ahead of an earlier completion",
             stand_in_pops, stand_in_passes);
    if (stand_in_passes == 0) error("no completer abort left ahead of an earlier completion");
    $display("completer aborts ahead of an earlier completion while an interrupt write waited %0d",
             interrupt_passes);
    if (interrupt_passes == 0) error("no completer abort passed a waiting interrupt write");
    if (errors == 0 && reg_writes > 500 && reg_reads > 500 && rejects > 500 && empty_answers > 0)
    begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("local test failed");
    end
    $finish;
  end

endmodule

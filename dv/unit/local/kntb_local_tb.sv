module kntb_local_tb;
  import kntb_pkg::*;

  localparam int unsigned PORT = 2;
  localparam int unsigned NUM_REQUESTS = 4000;
  localparam int unsigned MAX_CYCLES = 200000;

  logic clk;
  logic rst_n;
  kntb_port_cfg_t ctl_local_port_cfg;
  logic [NUM_CLASSES-1:0] cbuf_local_voq_nonempty;
  logic local_cbuf_desc_rd_req;
  kntb_class_e local_cbuf_desc_rd_class;
  logic cbuf_local_desc_rd_gnt;
  logic cbuf_local_desc_valid;
  kntb_desc_idx_t cbuf_local_desc_idx;
  kntb_desc_t cbuf_local_desc;
  logic local_cbuf_desc_free_valid;
  kntb_desc_idx_t local_cbuf_desc_free_idx;
  kntb_seq_t [NUM_PORTS-1:0] ing_local_posted_enq_seq;
  logic local_regs_req_valid;
  logic regs_local_req_credit;
  int regs_slots_used;
  kntb_bar0_req_t local_regs_req;
  logic regs_local_rsp_valid;
  kntb_bar0_rsp_t regs_local_rsp;
  logic local_egr_valid;
  kntb_internal_tlp_t local_egr_tlp;
  logic egr_local_pop;

  kntb_local #(
      .PORT(PORT)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctl_local_port_cfg        (ctl_local_port_cfg),
      .cbuf_local_voq_nonempty   (cbuf_local_voq_nonempty),
      .local_cbuf_desc_rd_req    (local_cbuf_desc_rd_req),
      .local_cbuf_desc_rd_class  (local_cbuf_desc_rd_class),
      .cbuf_local_desc_rd_gnt    (cbuf_local_desc_rd_gnt),
      .cbuf_local_desc_valid     (cbuf_local_desc_valid),
      .cbuf_local_desc_idx       (cbuf_local_desc_idx),
      .cbuf_local_desc           (cbuf_local_desc),
      .local_cbuf_desc_free_valid(local_cbuf_desc_free_valid),
      .local_cbuf_desc_free_idx  (local_cbuf_desc_free_idx),
      .ing_local_posted_enq_seq  (ing_local_posted_enq_seq),
      .local_regs_req_valid      (local_regs_req_valid),
      .regs_local_req_credit     (regs_local_req_credit),
      .local_regs_req            (local_regs_req),
      .regs_local_rsp_valid      (regs_local_rsp_valid),
      .regs_local_rsp            (regs_local_rsp),
      .local_egr_valid           (local_egr_valid),
      .local_egr_tlp             (local_egr_tlp),
      .egr_local_pop             (egr_local_pop)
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
  } queued_t;

  typedef struct {
    kntb_desc_idx_t idx;
    kntb_tlp_hdr_t hdr;
    logic [63:0] data;
    int ready_cycle;
  } answer_t;

  typedef struct {
    kntb_bar0_rsp_t rsp;
    int due;
  } rsp_t;

  own_e owner[256];
  queued_t local_queue[$];
  queued_t returns[$];
  kntb_desc_t bar0_expected[$];
  kntb_desc_idx_t bar0_expected_idx[$];
  answer_t answers[$];
  answer_t read_answers[$];
  rsp_t responses[$];
  kntb_seq_t [NUM_PORTS-1:0] seq_history[$];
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
    local_queue.push_back(item);
    created++;
  endtask

  task automatic cycle();
    @(negedge clk);
    cbuf_local_desc_valid = 1'b0;
    regs_local_rsp_valid  = 1'b0;

    // descriptor returns, in grant order
    if (returns.size() > 0 && returns[0].due <= cycle_count) begin
      queued_t item;
      item = returns.pop_front();
      cbuf_local_desc_valid = 1'b1;
      cbuf_local_desc_idx = item.idx;
      cbuf_local_desc = item.desc;
      if (item.desc.local_kind == LOCAL_BAR0) begin
        bar0_expected.push_back(item.desc);
        bar0_expected_idx.push_back(item.idx);
        if (item.desc.tlp_type == TLP_MRD) begin
          answer_t answer;
          answer.idx = item.idx;
          answer.hdr = completion(item.desc, CPL_SC, 1'b1);
          answer.data = '0;
          answer.ready_cycle = -1;
          answers.push_back(answer);
        end
      end else begin
        answer_t answer;
        answer.idx = item.idx;
        answer.hdr =
            completion(item.desc, item.desc.local_kind == LOCAL_REJECT_CA ? CPL_CA : CPL_UR, 1'b0);
        answer.data = '0;
        answer.ready_cycle = cycle_count;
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

    cbuf_local_voq_nonempty = '0;
    cbuf_local_voq_nonempty[LOCAL_QUEUE_CLASS] = local_queue.size() > 0;
    cbuf_local_voq_nonempty[CLS_CPL] = 1'($urandom);
    cbuf_local_desc_rd_gnt = local_queue.size() > 0 && $urandom_range(0, 9) < 7;
    regs_local_req_credit = regs_slots_used > 0 && $urandom_range(0, 9) < 6;
    if (regs_local_req_credit) regs_slots_used--;
    egr_local_pop = local_egr_valid && $urandom_range(0, 9) < 5;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if ($urandom_range(0, 9) == 0)
        ing_local_posted_enq_seq[q] = ing_local_posted_enq_seq[q] + 1'b1;
    end
    seq_history.push_back(ing_local_posted_enq_seq);

    @(posedge clk);
    #0;

    // pop handshake
    if (local_cbuf_desc_rd_req && cbuf_local_desc_rd_gnt) begin
      queued_t item;
      if (local_cbuf_desc_rd_class != LOCAL_QUEUE_CLASS) error("pop of another class");
      item = local_queue.pop_front();
      last_return_due = cycle_count + $urandom_range(1, 4) > last_return_due ?
          cycle_count + $urandom_range(1, 4) : last_return_due;
      item.due = last_return_due;
      owner[item.idx] = OWN_POPPED;
      returns.push_back(item);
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
          last_rsp_due = cycle_count + $urandom_range(1, 5) > last_rsp_due ?
              cycle_count + $urandom_range(1, 5) : last_rsp_due;
          rsp.due = last_rsp_due;
          responses.push_back(rsp);
        end
      end
    end

    // internal tlps, in order
    if (egr_local_pop) begin
      if (answers.size() == 0 || answers[0].ready_cycle < 0) begin
        error("internal tlp with no answer due");
      end else begin
        answer_t answer;
        bit stamp_seen;
        answer = answers.pop_front();
        if (local_egr_tlp.hdr !== answer.hdr)
          error($sformatf("internal header %p, expected %p", local_egr_tlp.hdr, answer.hdr));
        if (answer.hdr.tlp_type == TLP_CPLD && local_egr_tlp.data !== answer.data) begin
          error("internal data mismatch");
        end
        stamp_seen = 1'b0;
        for (int t = answer.ready_cycle; t <= cycle_count; t++) begin
          if (seq_history[t] == local_egr_tlp.stamp) stamp_seen = 1'b1;
        end
        if (!stamp_seen)
          error($sformatf("stamp %p not seen while the answer was built", local_egr_tlp.stamp));
        popped_answers.push_back(int'(answer.idx));
      end
    end

    // frees
    if (local_cbuf_desc_free_valid) begin
      int idx;
      int found;
      idx   = int'(local_cbuf_desc_free_idx);
      found = -1;
      foreach (free_allowed[i]) if (free_allowed[i] == idx) found = i;
      if (found < 0) begin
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
    cycle_count++;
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
    cbuf_local_desc_rd_gnt = 1'b0;
    cbuf_local_desc_valid = 1'b0;
    cbuf_local_desc_idx = '0;
    cbuf_local_desc = '0;
    ing_local_posted_enq_seq = '0;
    regs_local_req_credit = 1'b0;
    regs_slots_used = 0;
    regs_local_rsp_valid = 1'b0;
    regs_local_rsp = '0;
    egr_local_pop = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (created < NUM_REQUESTS && cycle_count < MAX_CYCLES) begin
      if ($urandom_range(0, 2) != 0) create_desc();
      cycle();
    end
    while (freed < created && cycle_count < MAX_CYCLES) cycle();
    repeat (10) cycle();

    if (freed != created) error($sformatf("%0d descriptors created, %0d freed", created, freed));
    if (answers.size() != 0 || bar0_expected.size() != 0 || local_egr_valid) begin
      error("work left after the drain");
    end
    $display("descriptors %0d, register writes %0d, reads %0d, rejects %0d", created, reg_writes,
             reg_reads, rejects);
    if (errors == 0 && reg_writes > 500 && reg_reads > 500 && rejects > 500) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("local test failed");
    end
    $finish;
  end

endmodule

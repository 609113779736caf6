// cover points of the test plan, sampled at the ports of the bridge and bound into kntb_top
module kntb_coverage
  import kntb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [NUM_PORTS-1:0] ctl_ntb_rx_valid,
  input kntb_beat_t [NUM_PORTS-1:0] ctl_ntb_rx_data,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_sop,
  input kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_hdr,
  input kntb_bar_hit_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_bar_hit,
  input logic [NUM_PORTS-1:0] ntb_ctl_tx_valid,
  input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_sop,
  input kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_hdr,
  input logic [NUM_PORTS-1:0] ctl_ntb_tx_ready,
  input kntb_credit_inc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit,
  input kntb_credit_infinite_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit_infinite,
  input kntb_port_cfg_t [NUM_PORTS-1:0] ctl_ntb_port_cfg,
  input logic [NUM_PORTS-1:0] ctl_ntb_link_up,
  input logic [NUM_PORTS-1:0] ctl_ntb_hot_reset,
  input logic [NUM_PORTS-1:0] ctl_ntb_flr,
  input logic mgmt_ntb_awvalid,
  input logic ntb_mgmt_awready,
  input logic [AXIL_ADDR_W-1:0] mgmt_ntb_awaddr,
  input logic mgmt_ntb_wvalid,
  input logic ntb_mgmt_wready,
  input logic [AXIL_DATA_W-1:0] mgmt_ntb_wdata,
  input logic ntb_mgmt_bvalid,
  input logic mgmt_ntb_bready,
  input logic mgmt_ntb_arvalid,
  input logic ntb_mgmt_arready,
  input logic [AXIL_ADDR_W-1:0] mgmt_ntb_araddr,
  input logic ntb_mgmt_rvalid,
  input logic mgmt_ntb_rready,
  input logic [AXIL_DATA_W-1:0] ntb_mgmt_rdata
);

  // starvation is a class without header or data credit for this many cycles
  localparam int unsigned STARVED_CYCLES = 32;
  localparam int unsigned UNMASK_WINDOW = 256;
  localparam int unsigned REWRITE_WINDOW = 16;
  localparam int unsigned RELEASE_WINDOW = 8;
  localparam int unsigned TAILS_PER_REQUESTER = 8;
  // the tail cap of a completer at the reset values
  localparam int unsigned TAIL_STORE_LIMIT = 109;
  localparam int unsigned TIMEOUT_SMALLEST = 28750;
  localparam int unsigned TIMEOUT_LARGEST = 36800000;

  typedef enum int {
    DIR_RX,
    DIR_TX
  } direction_e;

  typedef enum int {
    STARTS_SLOT0,
    STARTS_SLOT1,
    STARTS_BOTH
  } starts_e;

  typedef enum int {
    PHASE_IDLE,
    PHASE_MID_TLP,
    PHASE_SPLIT_READS,
    PHASE_PEER_READS,
    PHASE_RELEASE,
    PHASE_SECOND_EVENT
  } phase_e;

  typedef enum int {
    OUTCOME_UR,
    OUTCOME_CA,
    OUTCOME_FIREWALL,
    OUTCOME_XLATE_MISS,
    OUTCOME_PARTITION,
    OUTCOME_APERTURE,
    OUTCOME_POISONED_CPL,
    OUTCOME_POISONED_WRITE,
    OUTCOME_UNEXPECTED,
    OUTCOME_UNSUPPORTED,
    OUTCOME_BAR0_ACCESS,
    OUTCOME_UNAVAILABLE,
    OUTCOME_BLOCKED_DROP
  } outcome_e;

  typedef enum int {
    RESET_GLOBAL,
    RESET_LINK_DOWN,
    RESET_HOT_RESET,
    RESET_FLR
  } reset_e;

  typedef struct {
    int destination;
    int unsigned size;
    bit split;
    bit ends_4k;
    int unsigned pieces;
    bit interleaved;
  } read_t;

  // covergroups

  covergroup tlp_cg with function sample(int unsigned port, kntb_tlp_type_e tlp_type);
    option.per_instance = 0;
    destination: coverpoint port {bins port[] = {[0 : NUM_PORTS - 1]};}
    type_class: coverpoint tlp_type {
      bins posted_write = {TLP_MWR};
      bins nonposted_read = {TLP_MRD};
      bins completion = {TLP_CPL};
      bins completion_data = {TLP_CPLD};
    }
    type_class_by_destination: cross type_class, destination;
  endgroup

  covergroup start_cg with function sample(direction_e direction, int unsigned port, starts_e starts);
    option.per_instance = 0;
    side: coverpoint direction {bins rx = {DIR_RX}; bins tx = {DIR_TX};}
    beat_port: coverpoint port {bins port[] = {[0 : NUM_PORTS - 1]};}
    slots: coverpoint starts {
      bins slot0 = {STARTS_SLOT0};
      bins slot1 = {STARTS_SLOT1};
      bins both = {STARTS_BOTH};
    }
    starts_by_port: cross side, beat_port, slots;
  endgroup

  covergroup split_cg with function sample(int unsigned mps, int unsigned mrrs, bit rcb_128);
    option.per_instance = 0;
    requester_payload: coverpoint mps {bins size[] = {[0 : 2]};}
    completer_read_request: coverpoint mrrs {bins size[] = {[0 : 4]};}
    requester_rcb: coverpoint rcb_128 {bins rcb_64 = {0}; bins rcb_128 = {1};}
    sizes_in_split: cross requester_payload, completer_read_request, requester_rcb;
  endgroup

  covergroup resplit_cg with function sample(bit interleaved);
    option.per_instance = 0;
    across_4k: coverpoint interleaved {bins interleaved = {1};}
  endgroup

  covergroup tail_cg with function sample(bit joined, int unsigned held);
    option.per_instance = 0;
    tail_joined: coverpoint joined {bins joined = {1};}
    tails_held: coverpoint held {
      bins up_to_eight = {[1 : TAILS_PER_REQUESTER]};
      bins beyond_eight = {[TAILS_PER_REQUESTER + 1 : TAIL_STORE_LIMIT - 1]};
      bins at_limit = {[TAIL_STORE_LIMIT : $]};
    }
  endgroup

  covergroup outcome_cg with function sample(outcome_e outcome);
    option.per_instance = 0;
    received_outcome: coverpoint outcome {
      bins ur = {OUTCOME_UR};
      bins ca = {OUTCOME_CA};
      bins firewall_drop = {OUTCOME_FIREWALL};
      bins translation_miss = {OUTCOME_XLATE_MISS};
      bins partition_reject = {OUTCOME_PARTITION};
      bins aperture_reject = {OUTCOME_APERTURE};
      bins poisoned_completion = {OUTCOME_POISONED_CPL};
      bins poisoned_write = {OUTCOME_POISONED_WRITE};
      bins unexpected_completion = {OUTCOME_UNEXPECTED};
      bins unsupported = {OUTCOME_UNSUPPORTED};
      bins bar0_access = {OUTCOME_BAR0_ACCESS};
      bins unavailable = {OUTCOME_UNAVAILABLE};
      bins blocked_drop = {OUTCOME_BLOCKED_DROP};
    }
  endgroup

  covergroup contain_cg with function sample(int unsigned kind, int unsigned port, phase_e phase);
    option.per_instance = 0;
    event_type: coverpoint kind {bins link_down = {RESET_LINK_DOWN}; bins hot_reset = {RESET_HOT_RESET}; bins flr = {RESET_FLR};}
    event_port: coverpoint port {bins port[] = {[0 : NUM_PORTS - 1]};}
    event_phase: coverpoint phase {
      bins idle = {PHASE_IDLE};
      bins mid_tlp = {PHASE_MID_TLP};
      bins split_reads = {PHASE_SPLIT_READS};
      bins peer_reads = {PHASE_PEER_READS};
      bins during_release = {PHASE_RELEASE};
      bins second_event = {PHASE_SECOND_EVENT};
    }
    type_by_port_by_phase: cross event_type, event_port, event_phase;
  endgroup

  covergroup starve_cg with function sample(kntb_class_e credit_class);
    option.per_instance = 0;
    starved_class: coverpoint credit_class {bins posted = {CLS_P}; bins nonposted = {CLS_NP}; bins completion = {CLS_CPL};}
  endgroup

  covergroup corner_cg with function sample(int unsigned corner);
    option.per_instance = 0;
    corner_case: coverpoint corner {
      bins zero_length_read_starved = {0};
      bins timeout_smallest = {1};
      bins timeout_largest = {2};
      bins msix_pending_on_unmask = {3};
      bins doorbell_set_and_clear = {4};
      bins segment_rewrite_by_host = {5};
      bins segment_rewrite_by_management = {6};
      bins start_while_fenced = {7};
      bins release_during_other_purge = {8};
      bins release_held = {9};
    }
  endgroup

  covergroup reset_cg with function sample(reset_e kind);
    option.per_instance = 0;
    first_cycle_access: coverpoint kind {
      bins power_on = {RESET_GLOBAL};
      bins link_down_release = {RESET_LINK_DOWN};
      bins hot_reset_release = {RESET_HOT_RESET};
      bins flr_release = {RESET_FLR};
    }
  endgroup

  localparam int unsigned CORNER_ZERO_LENGTH = 0;
  localparam int unsigned CORNER_TIMEOUT_SMALLEST = 1;
  localparam int unsigned CORNER_TIMEOUT_LARGEST = 2;
  localparam int unsigned CORNER_MSIX_UNMASK = 3;
  localparam int unsigned CORNER_DOORBELL = 4;
  localparam int unsigned CORNER_SEGMENT_HOST = 5;
  localparam int unsigned CORNER_SEGMENT_MGMT = 6;
  localparam int unsigned CORNER_START_FENCED = 7;
  localparam int unsigned CORNER_RELEASE_OTHER_PURGE = 8;
  localparam int unsigned CORNER_RELEASE_HELD = 9;
  // a port ignores receive beats from the third cycle after its event on the pins
  localparam int unsigned FENCE_CYCLES = 3;

  tlp_cg tlp_cover = new();
  start_cg start_cover = new();
  split_cg split_cover = new();
  resplit_cg resplit_cover = new();
  tail_cg tail_cover = new();
  outcome_cg outcome_cover = new();
  contain_cg contain_cover = new();
  starve_cg starve_cover = new();
  corner_cg corner_cover = new();
  reset_cg reset_cover = new();

  // state rebuilt from the ports

  longint unsigned cycle;
  int unsigned cycles_out_of_reset;
  int unsigned bar2_slot_log2[NUM_PORTS];
  int unsigned bar4_segment_log2[NUM_PORTS];
  bit segment_valid[NUM_PORTS][BAR4_SEGMENTS];
  int unsigned segment_peer[NUM_PORTS][BAR4_SEGMENTS];
  longint unsigned segment_used[NUM_PORTS][BAR4_SEGMENTS];
  longint unsigned segment_rewritten[NUM_PORTS][BAR4_SEGMENTS];
  bit segment_rewritten_by_host[NUM_PORTS][BAR4_SEGMENTS];
  int unsigned timeout[NUM_PORTS];
  logic [31:0] msix_addr_lo[NUM_PORTS][MSIX_VECTORS];
  logic [31:0] msix_addr_hi[NUM_PORTS][MSIX_VECTORS];
  bit msix_masked[NUM_PORTS][MSIX_VECTORS];
  longint unsigned msix_unmask_cycle[NUM_PORTS][MSIX_VECTORS];
  longint unsigned doorbell_set_cycle[NUM_PORTS][NUM_PORTS];
  longint unsigned doorbell_clear_cycle[NUM_PORTS][NUM_PORTS];

  int unsigned rx_beats_left[NUM_PORTS];
  int unsigned tx_beats_left[NUM_PORTS];
  read_t own_reads[NUM_PORTS][int unsigned];
  bit peer_reads[NUM_PORTS][int unsigned];
  int unsigned held_tails[NUM_PORTS][int unsigned];

  longint hdr_credits[NUM_PORTS][NUM_CLASSES];
  longint data_credits[NUM_PORTS][NUM_CLASSES];
  int unsigned starved_run[NUM_PORTS][NUM_CLASSES];
  bit starved[NUM_PORTS][NUM_CLASSES];

  bit contained[NUM_PORTS];
  longint unsigned fence_cycle[NUM_PORTS];
  int unsigned contain_cause[NUM_PORTS];
  bit purge_done_seen[NUM_PORTS];
  longint release_start[NUM_PORTS];
  longint release_end[NUM_PORTS];
  longint release_response[NUM_PORTS];
  logic [NUM_PORTS-1:0] link_up_before;
  logic [NUM_PORTS-1:0] hot_reset_before;

  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [AXIL_DATA_W-1:0] write_data;
  bit write_addr_held;
  bit write_data_held;
  logic [AXIL_ADDR_W-1:0] read_addr;

  function automatic bit has_data(kntb_tlp_type_e tlp_type);
    return tlp_type inside {TLP_MWR, TLP_CPLD, TLP_IOWR, TLP_CFGWR, TLP_MSGD, TLP_ATOMIC};
  endfunction

  function automatic int unsigned payload_bytes(kntb_tlp_hdr_t hdr);
    return (hdr.length == 0) ? 4096 : 4 * int'(hdr.length);
  endfunction

  function automatic kntb_class_e class_of(kntb_tlp_type_e tlp_type);
    if (tlp_type inside {TLP_CPL, TLP_CPLD}) begin
      return CLS_CPL;
    end
    if (tlp_type inside {TLP_MWR, TLP_MSG, TLP_MSGD}) begin
      return CLS_P;
    end
    return CLS_NP;
  endfunction

  // bytes a read asks for, from its length and byte enables
  function automatic int unsigned read_bytes(kntb_tlp_hdr_t hdr);
    int unsigned bytes;
    bytes = payload_bytes(hdr);
    if (hdr.length == 1) begin
      return (hdr.first_be == 0) ? 0 : bytes;
    end
    for (int i = 0; i < 4 && !hdr.first_be[i]; i++) begin
      bytes--;
    end
    for (int i = 3; i >= 0 && !hdr.last_be[i]; i--) begin
      bytes--;
    end
    return bytes;
  endfunction

  function automatic int unsigned first_byte(kntb_tlp_hdr_t hdr);
    for (int i = 0; i < 4; i++) begin
      if (hdr.first_be[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  // destination of a bar2 or bar4 request under the translation state seen so far, -1 if none
  function automatic int destination_of(int source, kntb_tlp_hdr_t hdr, kntb_bar_hit_t hit);
    int unsigned segment;
    if (hit.bar2) begin
      return int'((hdr.addr >> bar2_slot_log2[source]) & 64'h3);
    end
    if (hit.bar4) begin
      segment = int'((hdr.addr >> bar4_segment_log2[source]) & 64'hFF);
      return segment_valid[source][segment] ? int'(segment_peer[source][segment]) : -1;
    end
    return -1;
  endfunction

  function automatic int unsigned read_key(kntb_tlp_hdr_t hdr);
    return {hdr.requester_id, 6'b0, hdr.tag};
  endfunction

  // bytes of a completion's payload that belong to the read
  function automatic int unsigned completion_bytes(kntb_tlp_hdr_t hdr);
    int unsigned room;
    if (hdr.tlp_type != TLP_CPLD) begin
      return 0;
    end
    room = payload_bytes(hdr) - int'(hdr.lower_addr[1:0]);
    return (int'(hdr.byte_count) == 0 || int'(hdr.byte_count) > room) ? room : int'(hdr.byte_count);
  endfunction

  function automatic bit completion_last(kntb_tlp_hdr_t hdr);
    int unsigned remaining;
    remaining = (hdr.byte_count == 0) ? 4096 : int'(hdr.byte_count);
    return hdr.tlp_type == TLP_CPL || hdr.cpl_status != CPL_SC || remaining <= completion_bytes(hdr);
  endfunction

  // register writes seen by the translation and interrupt state

  task automatic bar0_write(int port, int unsigned offset, logic [31:0] data, bit by_host);
    int unsigned index;
    int unsigned peer;
    if (offset == 32'h1820) begin
      bar2_slot_log2[port] = (data[5:0] < 20) ? 20 : (data[5:0] > 36) ? 36 : int'(data[5:0]);
    end else if (offset == 32'h1828) begin
      bar4_segment_log2[port] = (data[4:0] < 12) ? 12 : (data[4:0] > 28) ? 28 : int'(data[4:0]);
    end else if (offset >= 32'h1000 && offset < 32'h1800) begin
      index = (offset - 32'h1000) >> 3;
      if (offset[2] == 1'b0) begin
        segment_valid[port][index] = data[0];
        segment_peer[port][index] = int'(data[5:4]);
      end else begin
        if (segment_used[port][index] != 0 && cycle - segment_used[port][index] <= REWRITE_WINDOW) begin
          corner_cover.sample(by_host ? CORNER_SEGMENT_HOST : CORNER_SEGMENT_MGMT);
        end
        segment_rewritten[port][index] = cycle;
        segment_rewritten_by_host[port][index] = by_host;
      end
    end else if (offset >= 32'h3000 && offset < 32'h3200) begin
      index = (offset - 32'h3000) >> 4;
      case (offset[3:0])
        4'h0: msix_addr_lo[port][index] = data;
        4'h4: msix_addr_hi[port][index] = data;
        4'hC: begin
          if (msix_masked[port][index] && !data[0]) begin
            msix_unmask_cycle[port][index] = cycle;
          end
          msix_masked[port][index] = data[0];
        end
        default: ;
      endcase
    end else if (offset >= 32'h4000 && offset < 32'h4200) begin
      peer = (offset - 32'h4000) >> 7;
      if (peer != port && offset[6:0] == 7'h00 && data != 0) begin
        doorbell_set_cycle[port][peer] = cycle;
        if (doorbell_clear_cycle[port][peer] == cycle) begin
          corner_cover.sample(CORNER_DOORBELL);
        end
      end else if (peer != port && offset[6:0] == 7'h04 && data != 0) begin
        doorbell_clear_cycle[peer][port] = cycle;
        if (doorbell_set_cycle[peer][port] == cycle) begin
          corner_cover.sample(CORNER_DOORBELL);
        end
      end
    end
  endtask

  task automatic management_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    int unsigned port;
    if (addr >= 20'h10000 && addr < 20'h50000) begin
      bar0_write(int'(addr >> 16) - 1, int'(addr[15:0] & 16'hFFFC), data, 1'b0);
    end else if (addr >= 20'h00100 && addr < 20'h00300) begin
      port = int'((addr - 20'h00100) >> 7);
      case (addr[6:0])
        7'h44: timeout[port] = int'(data[25:0]);
        7'h74: begin
          if (data[0] && purge_done_seen[port]) begin
            release_end[port] = cycle + RELEASE_WINDOW;
            release_response[port] = cycle;
            for (int p = 0; p < NUM_PORTS; p++) begin
              if (p != int'(port) && contained[p] && !purge_done_seen[p]) begin
                corner_cover.sample(CORNER_RELEASE_OTHER_PURGE);
              end
            end
          end
        end
        default: ;
      endcase
    end
  endtask

  // an error that management has seen counted, captured or raised
  task automatic error_seen(int unsigned port, int unsigned code);
    case (code)
      ERR_XLATE_MISS: outcome_cover.sample(OUTCOME_XLATE_MISS);
      ERR_PARTITION: outcome_cover.sample(OUTCOME_PARTITION);
      ERR_APERTURE: outcome_cover.sample(OUTCOME_APERTURE);
      ERR_FIREWALL: outcome_cover.sample(OUTCOME_FIREWALL);
      ERR_UNEXPECTED: outcome_cover.sample(OUTCOME_UNEXPECTED);
      ERR_UNSUPPORTED: outcome_cover.sample(OUTCOME_UNSUPPORTED);
      ERR_BAR0_ACCESS: outcome_cover.sample(OUTCOME_BAR0_ACCESS);
      ERR_UNAVAILABLE: outcome_cover.sample(OUTCOME_UNAVAILABLE);
      ERR_TIMEOUT: begin
        if (timeout[port] <= TIMEOUT_SMALLEST) begin
          corner_cover.sample(CORNER_TIMEOUT_SMALLEST);
        end
        if (timeout[port] >= TIMEOUT_LARGEST) begin
          corner_cover.sample(CORNER_TIMEOUT_LARGEST);
        end
      end
      default: ;
    endcase
  endtask

  task automatic management_read(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    int unsigned port;
    // error codes of interrupt classes 0 to 6
    int unsigned class_code[7] = '{ERR_XLATE_MISS, ERR_PARTITION, ERR_APERTURE, ERR_FIREWALL, ERR_UNEXPECTED,
                                   ERR_ECC_UNCORR, ERR_TIMEOUT};
    if (addr >= 20'h00100 && addr < 20'h00300) begin
      port = int'((addr - 20'h00100) >> 7);
      if (addr[6:0] == 7'h70 && data[2]) begin
        purge_done_seen[port] = 1'b1;
      end
      if (addr[6:0] == 7'h70 && data[3]) begin
        corner_cover.sample(CORNER_RELEASE_HELD);
      end
      if (addr[6:0] == 7'h50 && data[0]) begin
        error_seen(port, int'(data[7:4]));
      end
      if (addr[6:0] == 7'h7C && data[15:0] != 0) begin
        outcome_cover.sample(OUTCOME_BLOCKED_DROP);
      end
    end else if (addr == 20'h00020) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < 7; k++) begin
          if (data[8*p+k]) begin
            error_seen(p, class_code[k]);
          end
        end
      end
    end else if (addr >= 20'h01000 && addr < 20'h01100 && data[15:0] != 0) begin
      error_seen(int'((addr - 20'h01000) >> 6), int'(addr[5:2]));
    end
  endtask

  // received tlps

  task automatic receive_start(int port, int slot);
    kntb_tlp_hdr_t hdr;
    kntb_bar_hit_t hit;
    int destination;
    int unsigned size;
    int unsigned segment;
    logic [31:0] data;
    read_t entry;
    hdr = ctl_ntb_rx_hdr[port][slot];
    hit = ctl_ntb_rx_bar_hit[port][slot];

    // register writes of the host
    if (hdr.tlp_type == TLP_MWR && hit.bar0 && hdr.length inside {1, 2}) begin
      for (int dw = 0; dw < int'(hdr.length); dw++) begin
        data = ctl_ntb_rx_data[port][SLOT_BYTES * 8 * slot + 32 * dw +: 32];
        bar0_write(port, int'(hdr.addr[15:0] & 16'hFFFC) + 4 * dw, data, 1'b1);
      end
    end

    // segments in use
    if (hit.bar4 && hdr.tlp_type inside {TLP_MWR, TLP_MRD}) begin
      segment = int'((hdr.addr >> bar4_segment_log2[port]) & 64'hFF);
      segment_used[port][segment] = cycle;
      if (segment_rewritten[port][segment] != 0 && cycle - segment_rewritten[port][segment] <= REWRITE_WINDOW) begin
        corner_cover.sample(segment_rewritten_by_host[port][segment] ? CORNER_SEGMENT_HOST : CORNER_SEGMENT_MGMT);
        segment_rewritten[port][segment] = 0;
      end
    end

    // reads of the host
    if (hdr.tlp_type == TLP_MRD && (hit.bar2 || hit.bar4)) begin
      destination = destination_of(port, hdr, hit);
      size = read_bytes(hdr);
      entry.destination = destination;
      entry.size = size;
      entry.split = 1'b0;
      entry.ends_4k = ((hdr.addr + first_byte(hdr) + size) % (1 << PAGE_LOG2)) == 0 && size > max_payload(port);
      entry.pieces = 0;
      entry.interleaved = 1'b0;
      if (destination >= 0 && destination != port && size > max_read_request(destination)) begin
        entry.split = 1'b1;
        split_cover.sample(mps_code(port), int'(ctl_ntb_port_cfg[destination].max_read_request),
                           ctl_ntb_port_cfg[port].rcb_128);
      end
      own_reads[port][read_key(hdr)] = entry;
    end

    // completions from the completer
    if (hdr.tlp_type == TLP_CPLD && hdr.cpl_status == CPL_SC) begin
      if (held_tails[port].exists(hdr.tag)) begin
        tail_cover.sample(1'b1, 0);
        held_tails[port].delete(hdr.tag);
      end
      if (!completion_last(hdr) && ((int'(hdr.lower_addr) + completion_bytes(hdr)) % requester_rcb(port)) != 0) begin
        held_tails[port][hdr.tag] = 1;
        if (requesters_toward(port) == 1) begin
          tail_cover.sample(1'b0, held_tails[port].num());
        end
      end
    end
    if (hdr.tlp_type inside {TLP_CPL, TLP_CPLD} && completion_last(hdr)) begin
      peer_reads[port].delete(int'(hdr.tag));
      held_tails[port].delete(hdr.tag);
    end
  endtask

  // transmitted tlps

  task automatic transmit_start(int port, int slot);
    kntb_tlp_hdr_t hdr;
    int unsigned key;
    int unsigned other_key;
    hdr = ntb_ctl_tx_hdr[port][slot];
    tlp_cover.sample(port, hdr.tlp_type);

    // credits and starvation
    if (hdr.tlp_type inside {TLP_MWR, TLP_MRD, TLP_CPL, TLP_CPLD}) begin
      if (starved[port][class_of(hdr.tlp_type)]) begin
        starve_cover.sample(class_of(hdr.tlp_type));
        if (hdr.tlp_type == TLP_MRD && hdr.length == 1 && hdr.first_be == 0) begin
          corner_cover.sample(CORNER_ZERO_LENGTH);
        end
        starved[port][class_of(hdr.tlp_type)] = 1'b0;
      end
      hdr_credits[port][class_of(hdr.tlp_type)]--;
      if (has_data(hdr.tlp_type)) begin
        data_credits[port][class_of(hdr.tlp_type)] -= (payload_bytes(hdr) + FC_UNIT_BYTES - 1) / FC_UNIT_BYTES;
      end
    end

    // outcomes seen by the requester
    if (hdr.tlp_type inside {TLP_CPL, TLP_CPLD}) begin
      if (hdr.cpl_status == CPL_UR) begin
        outcome_cover.sample(OUTCOME_UR);
      end
      if (hdr.cpl_status == CPL_CA) begin
        outcome_cover.sample(OUTCOME_CA);
      end
      if (hdr.poisoned) begin
        outcome_cover.sample(OUTCOME_POISONED_CPL);
      end
    end
    if (hdr.tlp_type == TLP_MWR && hdr.poisoned) begin
      outcome_cover.sample(OUTCOME_POISONED_WRITE);
    end

    // reads sent to the host
    if (hdr.tlp_type == TLP_MRD) begin
      peer_reads[port][int'(hdr.tag)] = 1'b1;
    end

    // interrupt writes after an unmask
    if (hdr.tlp_type == TLP_MWR && hdr.length == 1) begin
      for (int v = 0; v < MSIX_VECTORS; v++) begin
        if (msix_unmask_cycle[port][v] != 0 && cycle - msix_unmask_cycle[port][v] <= UNMASK_WINDOW &&
            hdr.addr == {msix_addr_hi[port][v], msix_addr_lo[port][v][31:2], 2'b00}) begin
          corner_cover.sample(CORNER_MSIX_UNMASK);
          msix_unmask_cycle[port][v] = 0;
        end
      end
    end

    // completions toward the requester
    if (hdr.tlp_type inside {TLP_CPL, TLP_CPLD}) begin
      key = read_key(hdr);
      if (own_reads[port].exists(key)) begin
        own_reads[port][key].pieces++;
        if (completion_last(hdr)) begin
          if (own_reads[port][key].ends_4k && own_reads[port][key].interleaved) begin
            resplit_cover.sample(1'b1);
          end
          own_reads[port].delete(key);
        end
      end

      // a piece of another read between two pieces of one read
      if (own_reads[port].first(other_key)) begin
        do begin
          if (other_key != key && own_reads[port][other_key].pieces > 0) begin
            own_reads[port][other_key].interleaved = 1'b1;
          end
        end while (own_reads[port].next(other_key));
      end
    end
  endtask

  function automatic int unsigned mps_code(int port);
    return (ctl_ntb_port_cfg[port].max_payload > 2) ? 2 : int'(ctl_ntb_port_cfg[port].max_payload);
  endfunction

  function automatic int unsigned max_payload(int port);
    return 128 << mps_code(port);
  endfunction

  function automatic int unsigned max_read_request(int port);
    return 128 << ctl_ntb_port_cfg[port].max_read_request;
  endfunction

  // the requester of a completion is not known at the completer, so the largest boundary of the others is taken
  function automatic int unsigned requester_rcb(int completer);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != completer && ctl_ntb_port_cfg[p].rcb_128) begin
        return 128;
      end
    end
    return 64;
  endfunction

  // tails at a completer fill one store only while a single requester reads from it
  function automatic int unsigned requesters_toward(int completer);
    int unsigned count;
    int unsigned key;
    count = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (own_reads[p].first(key)) begin
        do begin
          if (own_reads[p][key].destination == completer) begin
            count++;
            break;
          end
        end while (own_reads[p].next(key));
      end
    end
    return count;
  endfunction

  function automatic int unsigned beats_left(int slot, kntb_tlp_hdr_t hdr);
    int unsigned bytes;
    bytes = SLOT_BYTES * slot + (has_data(hdr.tlp_type) ? payload_bytes(hdr) : SLOT_BYTES);
    return (bytes + BEAT_BYTES - 1) / BEAT_BYTES - 1;
  endfunction

  // a tlp start at the released port or toward it
  function automatic bit first_access(int port);
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (ctl_ntb_rx_valid[q] && ctl_ntb_rx_sop[q][k] &&
            (q == port || destination_of(q, ctl_ntb_rx_hdr[q][k], ctl_ntb_rx_bar_hit[q][k]) == port)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // containment events

  task automatic port_event(int port, reset_e kind);
    bit any_split;
    int unsigned key;
    if (cycle <= release_end[port] && release_end[port] > 0) begin
      contain_cover.sample(kind, port, PHASE_RELEASE);
    end else if (contained[port]) begin
      contain_cover.sample(kind, port, PHASE_SECOND_EVENT);
    end else begin
      any_split = 1'b0;
      if (own_reads[port].first(key)) begin
        do begin
          any_split |= own_reads[port][key].split;
        end while (own_reads[port].next(key));
      end
      if (rx_beats_left[port] > 0 || tx_beats_left[port] > 0) begin
        contain_cover.sample(kind, port, PHASE_MID_TLP);
      end
      if (any_split) begin
        contain_cover.sample(kind, port, PHASE_SPLIT_READS);
      end
      if (peer_reads[port].num() > 0) begin
        contain_cover.sample(kind, port, PHASE_PEER_READS);
      end
      if (rx_beats_left[port] == 0 && tx_beats_left[port] == 0 && own_reads[port].num() == 0 &&
          peer_reads[port].num() == 0) begin
        contain_cover.sample(kind, port, PHASE_IDLE);
      end
    end
    if (!contained[port]) begin
      contain_cause[port] = kind;
      fence_cycle[port] = cycle + FENCE_CYCLES;
    end
    contained[port] = 1'b1;
    purge_done_seen[port] = 1'b0;
    release_end[port] = 0;
    release_response[port] = 0;
    own_reads[port].delete();
    peer_reads[port].delete();
    held_tails[port].delete();
    rx_beats_left[port] = 0;
  endtask

  // one pass per cycle over the ports

  always @(posedge clk) begin
    cycle++;
    if (rst_n !== 1'b1) begin
      cycles_out_of_reset = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        bar2_slot_log2[p] = BAR2_SLOT_LOG2_MIN;
        bar4_segment_log2[p] = BAR4_SEG_LOG2_MIN;
        timeout[p] = 28750000;
        contained[p] = 1'b0;
        purge_done_seen[p] = 1'b0;
        release_end[p] = 0;
        release_response[p] = 0;
        rx_beats_left[p] = 0;
        tx_beats_left[p] = 0;
        own_reads[p].delete();
        peer_reads[p].delete();
        held_tails[p].delete();
        for (int i = 0; i < BAR4_SEGMENTS; i++) begin
          segment_valid[p][i] = 1'b0;
          segment_used[p][i] = 0;
          segment_rewritten[p][i] = 0;
        end
        for (int v = 0; v < MSIX_VECTORS; v++) begin
          msix_masked[p][v] = 1'b1;
          msix_unmask_cycle[p][v] = 0;
          msix_addr_lo[p][v] = '0;
          msix_addr_hi[p][v] = '0;
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          hdr_credits[p][c] = 0;
          data_credits[p][c] = 0;
          starved_run[p][c] = 0;
          starved[p][c] = 1'b0;
        end
      end
      link_up_before = '1;
      hot_reset_before = '0;
      write_addr_held = 1'b0;
      write_data_held = 1'b0;
    end else begin
      cycles_out_of_reset++;

      // first access after the global reset
      if (cycles_out_of_reset <= 2 && (mgmt_ntb_awvalid || mgmt_ntb_arvalid)) begin
        reset_cover.sample(RESET_GLOBAL);
      end

      // management port
      if (mgmt_ntb_awvalid && ntb_mgmt_awready) begin
        write_addr = mgmt_ntb_awaddr;
        write_addr_held = 1'b1;
      end
      if (mgmt_ntb_wvalid && ntb_mgmt_wready) begin
        write_data = mgmt_ntb_wdata;
        write_data_held = 1'b1;
      end
      if (ntb_mgmt_bvalid && mgmt_ntb_bready && write_addr_held && write_data_held) begin
        management_write(write_addr, write_data);
        write_addr_held = 1'b0;
        write_data_held = 1'b0;
      end
      if (mgmt_ntb_arvalid && ntb_mgmt_arready) begin
        read_addr = mgmt_ntb_araddr;
      end
      if (ntb_mgmt_rvalid && mgmt_ntb_rready) begin
        management_read(read_addr, ntb_mgmt_rdata);
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        // port events
        if (link_up_before[p] && !ctl_ntb_link_up[p]) begin
          port_event(p, RESET_LINK_DOWN);
        end
        if (!hot_reset_before[p] && ctl_ntb_hot_reset[p]) begin
          port_event(p, RESET_HOT_RESET);
        end
        if (ctl_ntb_flr[p]) begin
          port_event(p, RESET_FLR);
        end
        if (release_response[p] != 0 && cycle - release_response[p] == 1) begin
          contained[p] = 1'b0;
        end
        if (release_response[p] != 0 && cycle - release_response[p] <= 2 && first_access(p)) begin
          reset_cover.sample(reset_e'(contain_cause[p]));
          release_response[p] = 0;
        end

        // receive beats
        if (ctl_ntb_rx_valid[p]) begin
          if (ctl_ntb_rx_sop[p] == 2'b11) begin
            start_cover.sample(DIR_RX, p, STARTS_BOTH);
          end else if (ctl_ntb_rx_sop[p] == 2'b01) begin
            start_cover.sample(DIR_RX, p, STARTS_SLOT0);
          end else if (ctl_ntb_rx_sop[p] == 2'b10) begin
            start_cover.sample(DIR_RX, p, STARTS_SLOT1);
          end
          if (ctl_ntb_rx_sop[p] == '0 && rx_beats_left[p] > 0) begin
            rx_beats_left[p]--;
          end
          for (int k = 0; k < NUM_SLOTS; k++) begin
            if (ctl_ntb_rx_sop[p][k]) begin
              rx_beats_left[p] = beats_left(k, ctl_ntb_rx_hdr[p][k]);
              receive_start(p, k);
              if (contained[p] && cycle >= fence_cycle[p]) begin
                corner_cover.sample(CORNER_START_FENCED);
              end
            end
          end
        end

        // transmit beats
        if (ntb_ctl_tx_valid[p] && ctl_ntb_tx_ready[p]) begin
          if (ntb_ctl_tx_sop[p] == 2'b11) begin
            start_cover.sample(DIR_TX, p, STARTS_BOTH);
          end else if (ntb_ctl_tx_sop[p] == 2'b01) begin
            start_cover.sample(DIR_TX, p, STARTS_SLOT0);
          end else if (ntb_ctl_tx_sop[p] == 2'b10) begin
            start_cover.sample(DIR_TX, p, STARTS_SLOT1);
          end
          if (ntb_ctl_tx_sop[p] == '0 && tx_beats_left[p] > 0) begin
            tx_beats_left[p]--;
          end
          for (int k = 0; k < NUM_SLOTS; k++) begin
            if (ntb_ctl_tx_sop[p][k]) begin
              tx_beats_left[p] = beats_left(k, ntb_ctl_tx_hdr[p][k]);
              transmit_start(p, k);
            end
          end
        end

        // transmit credits, taken from the second cycle out of reset
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (cycles_out_of_reset >= 2) begin
            hdr_credits[p][c] += ctl_ntb_tx_credit[p][c].hdr;
            data_credits[p][c] += ctl_ntb_tx_credit[p][c].data;
          end
          if ((hdr_credits[p][c] <= 0 && !ctl_ntb_tx_credit_infinite[p][c].hdr) ||
              (c != CLS_NP && data_credits[p][c] <= 0 && !ctl_ntb_tx_credit_infinite[p][c].data)) begin
            starved_run[p][c]++;
            if (starved_run[p][c] >= STARVED_CYCLES) begin
              starved[p][c] = 1'b1;
            end
          end else begin
            starved_run[p][c] = 0;
          end
        end
      end
      link_up_before = ctl_ntb_link_up;
      hot_reset_before = ctl_ntb_hot_reset;
    end
  end
endmodule

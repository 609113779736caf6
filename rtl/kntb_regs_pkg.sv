package kntb_regs_pkg;

  import kntb_pkg::*;

  localparam int unsigned NUM_REQUESTERS = NUM_PORTS + 1;
  localparam int unsigned REQUESTER_W = 3;
  localparam logic [REQUESTER_W-1:0] MGMT_REQUESTER = REQUESTER_W'(NUM_PORTS);
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned NUM_ERR_SOURCES = 5;
  // corrected cells read by an egress, one source per peer buffer
  localparam int unsigned NUM_CELL_SOURCES = NUM_PORTS - 1;
  localparam int unsigned STATUS_WORDS = 5;
  localparam int unsigned NUM_ERR_CODES = 13;
  localparam int unsigned DROP_COUNT_W = 16;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned IRQ_W = 32;
  localparam int unsigned OFFSET_W = BAR0_LOG2;
  localparam logic [31:0] ID_VALUE = 32'h4B4E_5442;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [3:0] SCHED_PAGE = 4'h2;
  localparam logic [3:0] MSIX_PAGE = 4'h3;
  localparam logic [3:0] DOORBELL_PAGE = 4'h4;

  // doorbell page, one block of words per peer
  localparam int unsigned NUM_MESSAGES = 4;
  localparam int unsigned NUM_SCRATCHPADS = 8;
  localparam int unsigned NUM_PAIRS = NUM_PORTS * (NUM_PORTS - 1) / 2;
  localparam int unsigned PAIR_W = 3;
  localparam logic [4:0] WORD_BELL_OUT = 5'd0;
  localparam logic [4:0] WORD_BELL_IN = 5'd1;
  localparam logic [4:0] WORD_BELL_MASK = 5'd2;
  localparam logic [4:0] WORD_VECTOR = 5'd3;
  localparam logic [4:0] WORD_MSG_STATUS = 5'd4;
  localparam logic [2:0] WORD_MSG_OUT = 3'd2;
  localparam logic [2:0] WORD_MSG_IN = 3'd3;
  localparam logic [1:0] WORD_SCRATCHPAD = 2'd2;

  typedef enum logic [5:0] {
    REG_UNMAPPED,
    REG_ID,
    REG_VERSION,
    REG_CAPS,
    REG_PORT_INFO,
    REG_PORT_STATUS,
    REG_ERR_ID,
    REG_SEG_LO,
    REG_SEG_HI,
    REG_BAR2_LO,
    REG_BAR2_HI,
    REG_BAR2_SLOT,
    REG_BAR2_ENABLE,
    REG_BAR4_SEG,
    REG_FW_ENABLE,
    REG_FW_ENTRY,
    REG_WEIGHT,
    REG_RATE,
    REG_DEPTH,
    REG_PARTITION,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_APERTURE_BASE_LO,
    REG_APERTURE_BASE_HI,
    REG_APERTURE_LIMIT_LO,
    REG_APERTURE_LIMIT_HI,
    REG_DEST_CAP,
    REG_CELL_RESERVE,
    REG_SPLIT_POOL,
    REG_DESC_RESERVE,
    REG_STALL_WEIGHT,
    REG_STALL_THRESHOLD,
    REG_TIMEOUT,
    REG_LOCK,
    REG_ERR_STATUS,
    REG_ERR_HDR,
    REG_ERR_COUNT,
    REG_DOORBELL,
    REG_MSIX,
    REG_CONTAIN_STATUS,
    REG_CONTAIN_RELEASE,
    REG_FENCE_DROPS,
    REG_BLOCK_DROPS,
    REG_STATS,
    REG_TRK_COUNT,
    REG_PURGE_DROPS,
    REG_BAR0_DROPS,
    REG_ECC_INJECT,
    REG_TRK_UNANSWERED
  } kntb_reg_kind_e;

  typedef struct packed {
    kntb_reg_kind_e kind;
    kntb_port_t port;
    logic [INDEX_W-1:0] index;
  } kntb_reg_sel_t;

  typedef struct packed {
    logic lookup;
    logic sched;
  } kntb_lock_t;

  // vectors of the interrupts that one peer raises at a host
  typedef struct packed {
    logic [MSIX_VECTOR_W-1:0] empty;
    logic [MSIX_VECTOR_W-1:0] message;
    logic [MSIX_VECTOR_W-1:0] bell;
  } kntb_vector_map_t;

  // one interrupt raised at a host, at most one per cycle
  typedef struct packed {
    logic valid;
    kntb_port_t port;
    logic [MSIX_VECTOR_W-1:0] vector;
  } kntb_raise_t;

  // scratchpad block shared by two hosts
  function automatic logic [PAIR_W-1:0] pair_index(input kntb_port_t first, input kntb_port_t second);
    logic [2*PORT_W-1:0] key;
    key = (first < second) ? {first, second} : {second, first};
    case (key)
      4'b00_01: return PAIR_W'(0);
      4'b00_10: return PAIR_W'(1);
      4'b00_11: return PAIR_W'(2);
      4'b01_10: return PAIR_W'(3);
      4'b01_11: return PAIR_W'(4);
      default: return PAIR_W'(5);
    endcase
  endfunction

  function automatic logic doorbell_word_mapped(input logic [4:0] word);
    return word <= WORD_MSG_STATUS || word[4:3] == 2'b01 || word[4:3] == WORD_SCRATCHPAD;
  endfunction

  function automatic logic [REG_DATA_W-1:0] merge(input logic [REG_DATA_W-1:0] old_value,
                                                  input logic [REG_DATA_W-1:0] new_value,
                                                  input logic [BE_W-1:0] be);
    logic [REG_DATA_W-1:0] result;
    for (int lane = 0; lane < BE_W; lane++) begin
      result[lane*8+:8] = be[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return result;
  endfunction

  function automatic logic [REG_DATA_W-1:0] byte_mask(input logic [BE_W-1:0] be);
    logic [REG_DATA_W-1:0] result;
    for (int lane = 0; lane < BE_W; lane++) begin
      result[lane*8+:8] = {8{be[lane]}};
    end
    return result;
  endfunction

  // class reserves padded to a power of two, so an index never reads past the end
  function automatic logic [CELL_CNT_W-1:0] cell_reserve_of(
      input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] reserve, input logic [1:0] index);
    logic [3:0][CELL_CNT_W-1:0] padded;
    padded = {{(4 - NUM_CLASSES) * CELL_CNT_W{1'b0}}, reserve};
    return padded[index];
  endfunction

  function automatic logic [DESC_CNT_W-1:0] desc_reserve_of(
      input logic [NUM_CLASSES-1:0][DESC_CNT_W-1:0] reserve, input logic [1:0] index);
    logic [3:0][DESC_CNT_W-1:0] padded;
    padded = {{(4 - NUM_CLASSES) * DESC_CNT_W{1'b0}}, reserve};
    return padded[index];
  endfunction

  function automatic kntb_reg_sel_t decode_bar0(input logic [OFFSET_W-1:0] addr,
                                                input kntb_port_t port);
    kntb_reg_sel_t sel;
    sel = '{kind: REG_UNMAPPED, port: port, index: '0};
    case (addr[15:12])
      4'h0: begin
        case (addr[11:0])
          12'h000: sel.kind = REG_ID;
          12'h004: sel.kind = REG_PORT_INFO;
          12'h008: sel.kind = REG_PORT_STATUS;
          12'h00C: sel.kind = REG_ERR_ID;
          default: sel.kind = REG_UNMAPPED;
        endcase
      end
      BAR0_LOOKUP_PAGE: begin
        if (!addr[11]) begin
          sel.kind  = addr[2] ? REG_SEG_HI : REG_SEG_LO;
          sel.index = addr[10:3];
        end else if (addr[11:5] == 7'h40) begin
          sel.kind  = addr[2] ? REG_BAR2_HI : REG_BAR2_LO;
          sel.index = INDEX_W'(addr[4:3]);
        end else if (addr[11:7] == 5'h12) begin
          sel.kind  = REG_FW_ENTRY;
          sel.index = INDEX_W'(addr[6:2]);
        end else begin
          case (addr[11:0])
            12'h820: sel.kind = REG_BAR2_SLOT;
            12'h824: sel.kind = REG_BAR2_ENABLE;
            12'h828: sel.kind = REG_BAR4_SEG;
            12'h830: sel.kind = REG_FW_ENABLE;
            default: sel.kind = REG_UNMAPPED;
          endcase
        end
      end
      SCHED_PAGE: begin
        sel.index = INDEX_W'(addr[3:2]);
        if (addr[11:6] == '0) begin
          case (addr[5:4])
            2'd0: sel.kind = REG_WEIGHT;
            2'd1: sel.kind = REG_RATE;
            2'd2: sel.kind = REG_DEPTH;
            default: sel.kind = REG_UNMAPPED;
          endcase
        end
      end
      MSIX_PAGE: begin
        // table at 0x000, pending bits at 0x800
        if (addr[11:9] == '0) begin
          sel.kind  = REG_MSIX;
          sel.index = {1'b0, addr[8:2]};
        end else if (addr[11:3] == 9'h100) begin
          sel.kind  = REG_MSIX;
          sel.index = {1'b1, 6'd0, addr[2]};
        end
      end
      DOORBELL_PAGE: begin
        if (addr[11:9] == '0 && addr[8:7] != port && doorbell_word_mapped(addr[6:2])) begin
          sel.kind  = REG_DOORBELL;
          sel.index = {1'b0, addr[8:2]};
        end
      end
      default: sel.kind = REG_UNMAPPED;
    endcase
    return sel;
  endfunction

  function automatic kntb_reg_sel_t decode_global(input logic [OFFSET_W-1:0] addr);
    kntb_reg_sel_t sel;
    logic block_hit;
    sel = '{kind: REG_UNMAPPED, port: '0, index: INDEX_W'(addr[3:2])};
    block_hit = 1'b0;
    case (addr[9:7])
      3'd2: sel.port = kntb_port_t'(0);
      3'd3: sel.port = kntb_port_t'(1);
      3'd4: sel.port = kntb_port_t'(2);
      3'd5: sel.port = kntb_port_t'(3);
      default: sel.port = '0;
    endcase
    if (addr[15:8] == 8'h00) begin
      case (addr[7:0])
        8'h00: sel.kind = REG_ID;
        8'h04: sel.kind = REG_VERSION;
        8'h08: sel.kind = REG_CAPS;
        8'h10, 8'h14, 8'h18, 8'h1C: sel.kind = REG_PARTITION;
        8'h20: sel.kind = REG_IRQ_STATUS;
        8'h24: sel.kind = REG_IRQ_ENABLE;
        default: sel.kind = REG_UNMAPPED;
      endcase
    end else if (addr[15:10] == '0 && addr[9:7] inside {3'd2, 3'd3, 3'd4, 3'd5}) begin
      block_hit = 1'b1;
    end else if (addr[15:8] == 8'h10) begin
      sel.port  = addr[7:6];
      sel.index = INDEX_W'(addr[5:2]);
      if (addr[5:2] != '0 && addr[5:2] <= 4'(NUM_ERR_CODES)) begin
        sel.kind = REG_ERR_COUNT;
      end
    end else if (addr[15:8] == 8'h30) begin
      // port status and test block
      sel.port = addr[7:6];
      case (addr[5:0])
        6'h00: sel.kind = REG_TRK_COUNT;
        6'h04: sel.kind = REG_PURGE_DROPS;
        6'h08: sel.kind = REG_BAR0_DROPS;
        6'h0C: sel.kind = REG_ECC_INJECT;
        6'h10: sel.kind = REG_TRK_UNANSWERED;
        default: sel.kind = REG_UNMAPPED;
      endcase
    end else if (addr[15:9] == 7'h10) begin
      // pair counters: source, destination, counter and word
      sel.port  = addr[8:7];
      sel.index = INDEX_W'({addr[6:2]});
      if (addr[4:3] != 2'd3) begin
        sel.kind = REG_STATS;
      end
    end
    if (block_hit) begin
      case (addr[6:0])
        7'h00: sel.kind = REG_APERTURE_BASE_LO;
        7'h04: sel.kind = REG_APERTURE_BASE_HI;
        7'h08: sel.kind = REG_APERTURE_LIMIT_LO;
        7'h0C: sel.kind = REG_APERTURE_LIMIT_HI;
        7'h10, 7'h14, 7'h18, 7'h1C: sel.kind = REG_DEST_CAP;
        7'h20, 7'h24, 7'h28: sel.kind = REG_CELL_RESERVE;
        7'h2C: sel.kind = REG_SPLIT_POOL;
        7'h30, 7'h34, 7'h38: sel.kind = REG_DESC_RESERVE;
        7'h3C: sel.kind = REG_STALL_WEIGHT;
        7'h40: sel.kind = REG_STALL_THRESHOLD;
        7'h44: sel.kind = REG_TIMEOUT;
        7'h48: sel.kind = REG_LOCK;
        7'h50: sel.kind = REG_ERR_STATUS;
        7'h54, 7'h58, 7'h5C, 7'h60, 7'h64, 7'h68: begin
          sel.kind  = REG_ERR_HDR;
          sel.index = INDEX_W'(addr[6:2] - 5'h15);
        end
        7'h70: sel.kind = REG_CONTAIN_STATUS;
        7'h74: sel.kind = REG_CONTAIN_RELEASE;
        7'h78: sel.kind = REG_FENCE_DROPS;
        7'h7C: sel.kind = REG_BLOCK_DROPS;
        default: sel.kind = REG_UNMAPPED;
      endcase
    end
    return sel;
  endfunction

  function automatic logic [REG_DATA_W-1:0] header_word(input kntb_tlp_hdr_t hdr,
                                                        input logic [INDEX_W-1:0] index);
    case (index)
      INDEX_W'(0):
      return {
        hdr.cpl_status,
        hdr.poisoned,
        hdr.attr.ido,
        hdr.attr.ro,
        hdr.attr.ns,
        hdr.tc,
        hdr.last_be,
        hdr.first_be,
        hdr.length,
        hdr.tlp_type
      };
      INDEX_W'(1): return {6'd0, hdr.tag, hdr.requester_id};
      INDEX_W'(2): return hdr.addr[31:0];
      INDEX_W'(3): return hdr.addr[63:32];
      INDEX_W'(4): return {16'd0, hdr.completer_id};
      default: return {9'd0, hdr.lower_addr, 3'd0, hdr.byte_count};
    endcase
  endfunction

  function automatic logic [5:0] clamp_slot(input logic [5:0] value);
    if (value < 6'(BAR2_SLOT_LOG2_MIN)) return 6'(BAR2_SLOT_LOG2_MIN);
    if (value > 6'(BAR2_SLOT_LOG2_MAX)) return 6'(BAR2_SLOT_LOG2_MAX);
    return value;
  endfunction

  function automatic logic [CELL_CNT_W-1:0] clamp_split_pool(input logic [CELL_CNT_W-1:0] value);
    return (value > CELL_CNT_W'(SPLIT_POOL_MAX)) ? CELL_CNT_W'(SPLIT_POOL_MAX) : value;
  endfunction

  function automatic logic [4:0] clamp_segment(input logic [4:0] value);
    if (value < 5'(BAR4_SEG_LOG2_MIN)) return 5'(BAR4_SEG_LOG2_MIN);
    if (value > 5'(BAR4_SEG_LOG2_MAX)) return 5'(BAR4_SEG_LOG2_MAX);
    return value;
  endfunction

endpackage

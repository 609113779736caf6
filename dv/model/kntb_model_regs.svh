// register state as the register manual defines it, with the lookup decisions that depend on it
class kntb_model_regs;
  localparam int unsigned MANAGEMENT = NUM_PORTS;
  localparam int unsigned LOOKUP_PAGE_WORDS = 1024;
  localparam int unsigned SCHED_WORDS = 12;
  localparam int unsigned PORT_BLOCK_WORDS = 32;

  localparam bit [31:0] ID_VALUE = 32'h4B4E5442;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] CAPS_VALUE = 32'h0100_2004;
  localparam bit [31:0] PORT_INFO_VALUE = 32'h0100_2040;

  localparam int unsigned PAGE_IDENTITY = 0;
  localparam int unsigned PAGE_LOOKUP = 1;
  localparam int unsigned PAGE_SCHED = 2;
  localparam int unsigned PAGE_MSIX = 3;
  localparam int unsigned PAGE_DOORBELL = 4;
  localparam int unsigned MSIX_TABLE_END = 'h3200;
  localparam int unsigned MSIX_PBA_LO = 'h3800;
  localparam int unsigned MSIX_PBA_HI = 'h3804;
  localparam int unsigned PEER_BLOCKS = 'h4000;
  localparam int unsigned PEER_BLOCK_BYTES = 'h80;
  localparam int unsigned PEER_MSG_STATUS = 'h10;
  localparam int unsigned PEER_MSG_OUT = 'h20;
  localparam int unsigned PEER_MAPPED_END = 'h60;
  localparam int unsigned PEER_DB_MASK = 'h08;
  localparam int unsigned PEER_DB_VECTOR = 'h0C;
  localparam int unsigned MSIX_WORDS = 128;
  localparam bit [31:0] DB_VECTOR_MASK = 32'h001F_1F1F;

  localparam int unsigned SEG_TABLE_END = 16'h1800;
  localparam int unsigned BAR2_BASE_START = 16'h1800;
  localparam int unsigned BAR2_BASE_END = 16'h1820;
  localparam int unsigned BAR2_SLOT_LOG2_OFFSET = 16'h1820;
  localparam int unsigned BAR2_ENABLE_OFFSET = 16'h1824;
  localparam int unsigned BAR4_SEG_LOG2_OFFSET = 16'h1828;
  localparam int unsigned FW_ENABLE_OFFSET = 16'h1830;
  localparam int unsigned FW_ENTRY_START = 16'h1900;
  localparam int unsigned FW_ENTRY_END = 16'h1980;
  localparam bit [31:0] SEG_LO_MASK = 32'hFFFF_F031;
  localparam bit [31:0] BAR2_LO_MASK = 32'hFFF0_0000;
  localparam bit [31:0] FW_ENTRY_MASK = 32'h03FF_FFFF;
  localparam bit [31:0] PAGE_ADDRESS_MASK = 32'hFFFF_F000;

  localparam int unsigned WEIGHT_RESET = 1;
  localparam int unsigned DEPTH_RESET = 4096;
  localparam int unsigned TIMEOUT_RESET = 28_750_000;

  localparam int unsigned GLOBAL_PARTITION = 'h10;
  localparam int unsigned GLOBAL_IRQ_STATUS = 'h20;
  localparam int unsigned GLOBAL_IRQ_ENABLE = 'h24;
  localparam int unsigned GLOBAL_PORT_BLOCKS = 'h100;
  localparam int unsigned PORT_BLOCK_BYTES = 'h80;
  localparam int unsigned GLOBAL_COUNTERS = 'h1000;
  localparam int unsigned COUNTER_BLOCK_BYTES = 'h40;
  localparam int unsigned LAST_ERROR_CODE = 13;
  localparam int unsigned GLOBAL_STATS = 'h2000;
  localparam int unsigned STATS_SOURCE_BYTES = 'h80;
  localparam int unsigned STATS_DEST_BYTES = 'h20;
  localparam int unsigned STATS_COUNTERS = 3;
  localparam int unsigned GLOBAL_STATUS = 'h3000;
  localparam int unsigned STATUS_BLOCK_BYTES = 'h40;
  localparam int unsigned STATUS_BLOCK_END = 'h14;
  localparam int unsigned GLOBAL_SPACE = 'h10000;
  localparam int unsigned MGMT_SPACE_END = 'h50000;
  localparam bit [31:0] IRQ_ENABLE_MASK = 32'h7F7F_7F7F;

  localparam int unsigned BLOCK_APERTURE_BASE_LO = 'h00;
  localparam int unsigned BLOCK_APERTURE_BASE_HI = 'h04;
  localparam int unsigned BLOCK_APERTURE_LIMIT_LO = 'h08;
  localparam int unsigned BLOCK_APERTURE_LIMIT_HI = 'h0C;
  localparam int unsigned BLOCK_LOCK = 'h48;
  localparam int unsigned BLOCK_ERR_STATUS = 'h50;
  localparam int unsigned BLOCK_ERR_HDR_END = 'h6C;
  localparam int unsigned BLOCK_CONTAIN_STATUS = 'h70;
  localparam int unsigned BLOCK_END = 'h80;
  localparam bit [1:0] LOCK_LOOKUP = 2'b01;
  localparam bit [1:0] LOCK_SCHED = 2'b10;

  localparam int RESPONSE_OKAY = 0;
  localparam int RESPONSE_SLVERR = 2;
  localparam int RESPONSE_EITHER = -1;

  bit [31:0] lookup_page[NUM_PORTS][LOOKUP_PAGE_WORDS];
  bit [31:0] sched_page[NUM_PORTS][SCHED_WORDS];
  bit [31:0] port_block[NUM_PORTS][PORT_BLOCK_WORDS];
  bit [31:0] partition[NUM_PORTS];
  bit [31:0] irq_enable;
  bit [63:0] staging[NUM_PORTS+1];

  // page 3 table and the page 4 registers that only the owning host writes
  bit [31:0] msix_table[NUM_PORTS][MSIX_WORDS];
  bit [31:0] db_mask[NUM_PORTS][NUM_PORTS];
  bit [31:0] db_vector[NUM_PORTS][NUM_PORTS];

  function new();
    reset();
  endfunction

  function void reset();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int word = 0; word < LOOKUP_PAGE_WORDS; word++) begin
        lookup_page[port][word] = '0;
      end
      lookup_page[port][word_of(BAR2_SLOT_LOG2_OFFSET)] = BAR2_SLOT_LOG2_MIN;
      lookup_page[port][word_of(BAR4_SEG_LOG2_OFFSET)] = BAR4_SEG_LOG2_MIN;

      for (int source = 0; source < NUM_PORTS; source++) begin
        sched_page[port][source] = WEIGHT_RESET;
        sched_page[port][4+source] = 0;
        sched_page[port][8+source] = DEPTH_RESET;
      end

      for (int word = 0; word < PORT_BLOCK_WORDS; word++) begin
        port_block[port][word] = '0;
      end
      port_block[port][BLOCK_APERTURE_LIMIT_LO/4] = 32'hFFFF_F000;
      port_block[port][BLOCK_APERTURE_LIMIT_HI/4] = 32'hFFFF_FFFF;
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        port_block[port][4+dest] = 256;
      end
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        port_block[port][8+class_index] = 32;
        port_block[port][12+class_index] = 16;
      end
      port_block[port][15] = 8;
      port_block[port][16] = 4096;
      port_block[port][17] = TIMEOUT_RESET;

      partition[port] = '0;

      for (int word = 0; word < MSIX_WORDS; word++) begin
        msix_table[port][word] = (word % 4 == 3) ? 32'h1 : 32'h0;
      end
      for (int peer = 0; peer < NUM_PORTS; peer++) begin
        db_mask[port][peer] = '0;
        db_vector[port][peer] = 32'(peer) | (32'(4 + peer) << 8) | (32'(8 + peer) << 16);
      end
    end
    irq_enable = '0;
    for (int requester = 0; requester <= NUM_PORTS; requester++) begin
      staging[requester] = '0;
    end
  endfunction

  function kntb_model_regs copy();
    kntb_model_regs other;
    other = new();
    other.lookup_page = lookup_page;
    other.sched_page = sched_page;
    other.port_block = port_block;
    other.partition = partition;
    other.irq_enable = irq_enable;
    other.staging = staging;
    other.msix_table = msix_table;
    other.db_mask = db_mask;
    other.db_vector = db_vector;
    return other;
  endfunction

  // lookup and read state only, so staging registers are left out
  // compared word by word, because a whole-array compare expands into one huge expression in
  // the C++ of some simulators and takes minutes to compile
  function bit same_as(kntb_model_regs other);
    foreach (lookup_page[port, word]) begin
      if (lookup_page[port][word] != other.lookup_page[port][word]) return 0;
    end
    foreach (sched_page[port, word]) begin
      if (sched_page[port][word] != other.sched_page[port][word]) return 0;
    end
    foreach (port_block[port, word]) begin
      if (port_block[port][word] != other.port_block[port][word]) return 0;
    end
    foreach (partition[port]) begin
      if (partition[port] != other.partition[port]) return 0;
    end
    foreach (msix_table[port, word]) begin
      if (msix_table[port][word] != other.msix_table[port][word]) return 0;
    end
    foreach (db_mask[port, peer]) begin
      if (db_mask[port][peer] != other.db_mask[port][peer] || db_vector[port][peer] != other.db_vector[port][peer]) begin
        return 0;
      end
    end
    return irq_enable == other.irq_enable;
  endfunction

  static function int unsigned word_of(int unsigned offset);
    return (offset - 'h1000) / 4;
  endfunction

  static function bit [31:0] byte_mask(bit [3:0] be);
    bit [31:0] mask;
    for (int lane = 0; lane < 4; lane++) begin
      mask[8*lane+:8] = {8{be[lane]}};
    end
    return mask;
  endfunction

  static function bit [31:0] merge(bit [31:0] old_value, bit [31:0] data, bit [3:0] be, bit [31:0] field_mask);
    bit [31:0] written;
    written = byte_mask(be) & field_mask;
    return (old_value & ~written) | (data & written);
  endfunction

  // decoded lookup state
  function int unsigned slot_log2(int port);
    return lookup_page[port][word_of(BAR2_SLOT_LOG2_OFFSET)];
  endfunction

  function int unsigned segment_log2(int port);
    return lookup_page[port][word_of(BAR4_SEG_LOG2_OFFSET)];
  endfunction

  function bit [63:0] window_base(int port, int slot);
    return {lookup_page[port][word_of(BAR2_BASE_START + 8*slot + 4)],
            lookup_page[port][word_of(BAR2_BASE_START + 8*slot)] & BAR2_LO_MASK};
  endfunction

  function bit window_enabled(int port, int slot);
    return lookup_page[port][word_of(BAR2_ENABLE_OFFSET)][slot];
  endfunction

  function bit [31:0] segment_low(int port, int segment);
    return lookup_page[port][2*segment];
  endfunction

  function bit [63:0] segment_base(int port, int segment);
    return {lookup_page[port][2*segment+1], lookup_page[port][2*segment] & PAGE_ADDRESS_MASK};
  endfunction

  function bit [63:0] aperture_base(int port);
    return {port_block[port][BLOCK_APERTURE_BASE_HI/4], port_block[port][BLOCK_APERTURE_BASE_LO/4]} >> PAGE_LOG2;
  endfunction

  function bit [63:0] aperture_limit(int port);
    return {port_block[port][BLOCK_APERTURE_LIMIT_HI/4], port_block[port][BLOCK_APERTURE_LIMIT_LO/4]} >> PAGE_LOG2;
  endfunction

  function bit [1:0] lock(int port);
    return port_block[port][BLOCK_LOCK/4][1:0];
  endfunction

  function bit firewall_allows(int port, bit [15:0] requester_id);
    bit [31:0] entry;
    if (!lookup_page[port][word_of(FW_ENABLE_OFFSET)][0]) begin
      return 1'b1;
    end
    for (int index = 0; index < FW_ENTRIES; index++) begin
      entry = lookup_page[port][word_of(FW_ENTRY_START) + index];
      case (entry[25:24])
        2'd1: if (entry[15:0] == requester_id) return 1'b1;
        2'd2: if (requester_id[15:8] >= entry[15:8] && requester_id[15:8] <= entry[23:16]) return 1'b1;
        default: ;
      endcase
    end
    return 1'b0;
  endfunction

  // translation and checks of a bar2 or bar4 request of length dws; dest is -1 on any error
  function void lookup(int source, bit use_bar4, bit [63:0] address, int unsigned length_dws,
                       bit [15:0] requester_id, output int dest, output bit [63:0] translated,
                       output kntb_err_code_e error, output int target);
    int unsigned size_log2;
    bit [63:0] region;
    bit [63:0] first_offset;
    bit [63:0] last_offset;
    bit [63:0] window_offset;
    bit [63:0] last_byte;
    int unsigned index;
    int unsigned last_index;

    dest = -1;
    target = -1;
    translated = '0;
    error = ERR_XLATE_MISS;
    size_log2 = use_bar4 ? segment_log2(source) : slot_log2(source);
    region = use_bar4 ? (64'd256 << size_log2) : (64'd4 << size_log2);
    first_offset = {address[63:2], 2'b00} % region;
    last_offset = first_offset + 4 * length_dws - 1;
    index = first_offset >> size_log2;
    last_index = last_offset >> size_log2;
    if (index != last_index) begin
      return;
    end
    window_offset = first_offset & ((64'd1 << size_log2) - 1);

    if (use_bar4) begin
      if (!segment_low(source, index)[0] || segment_low(source, index)[5:4] == source) begin
        return;
      end
      dest = segment_low(source, index)[5:4];
      translated = (segment_base(source, index) & ~((64'd1 << size_log2) - 1)) | window_offset;
    end else begin
      if (index == source || !window_enabled(source, index)) begin
        return;
      end
      dest = index;
      translated = (window_base(source, index) & ~((64'd1 << size_log2) - 1)) | window_offset;
    end
    translated[1:0] = address[1:0];
    target = dest;

    last_byte = {translated[63:2], 2'b00} + 4 * length_dws - 1;
    if (!partition[source][dest]) begin
      error = ERR_PARTITION;
    end else if ((translated >> PAGE_LOG2) < aperture_base(dest) || (translated >> PAGE_LOG2) > aperture_limit(dest) ||
                 (last_byte >> PAGE_LOG2) < aperture_base(dest) || (last_byte >> PAGE_LOG2) > aperture_limit(dest)) begin
      error = ERR_APERTURE;
    end else if (!firewall_allows(source, requester_id)) begin
      error = ERR_FIREWALL;
    end else begin
      error = ERR_NONE;
      return;
    end
    dest = -1;
  endfunction

  // page and offset decode of one bar0 word; mapped is 0 for a gap
  static function void bar0_decode(int port, int unsigned offset, output int unsigned page, output bit mapped);
    int unsigned block;
    int unsigned block_offset;
    page = offset >> 12;
    block = (offset - PEER_BLOCKS) / PEER_BLOCK_BYTES;
    block_offset = (offset - PEER_BLOCKS) % PEER_BLOCK_BYTES;
    case (page)
      PAGE_IDENTITY: mapped = offset < 'h10;
      PAGE_LOOKUP: mapped = offset < BAR2_BASE_END || offset == BAR2_SLOT_LOG2_OFFSET ||
          offset == BAR2_ENABLE_OFFSET || offset == BAR4_SEG_LOG2_OFFSET || offset == FW_ENABLE_OFFSET ||
          (offset >= FW_ENTRY_START && offset < FW_ENTRY_END);
      PAGE_SCHED: mapped = offset < 'h2030;
      PAGE_MSIX: mapped = offset < MSIX_TABLE_END || offset == MSIX_PBA_LO || offset == MSIX_PBA_HI;
      PAGE_DOORBELL: mapped = offset >= PEER_BLOCKS && block < NUM_PORTS && block != port &&
          (block_offset <= PEER_MSG_STATUS || (block_offset >= PEER_MSG_OUT && block_offset < PEER_MAPPED_END));
      default: mapped = 1'b0;
    endcase
  endfunction

  // one register write into the bar0 of port by a host or MANAGEMENT, returning the code a host write logs
  function kntb_err_code_e bar0_write(int port, int requester, int unsigned offset, bit [31:0] data, bit [3:0] be);
    int unsigned page;
    bit mapped;
    int unsigned word;
    int unsigned value;

    offset = offset & 'hFFFC;
    bar0_decode(port, offset, page, mapped);
    if (!mapped) begin
      return (requester == MANAGEMENT) ? ERR_NONE : ERR_BAR0_ACCESS;
    end
    if (requester != MANAGEMENT) begin
      if ((page == PAGE_LOOKUP && lock(port)[0]) || (page == PAGE_SCHED && lock(port)[1])) begin
        return ERR_BAR0_ACCESS;
      end
    end

    case (page)
      PAGE_LOOKUP: begin
        word = word_of(offset);
        if (offset < BAR2_BASE_END) begin
          if (!offset[2]) begin
            staging[requester][31:0] = merge(staging[requester][31:0], data, be, '1);
          end else begin
            staging[requester][63:32] = merge(staging[requester][63:32], data, be, '1);
            lookup_page[port][word-1] = staging[requester][31:0] &
                ((offset < SEG_TABLE_END) ? SEG_LO_MASK : BAR2_LO_MASK);
            lookup_page[port][word] = staging[requester][63:32];
          end
        end else if (offset == BAR2_SLOT_LOG2_OFFSET) begin
          if (be[0]) begin
            value = data[5:0];
            lookup_page[port][word] = (value < BAR2_SLOT_LOG2_MIN) ? BAR2_SLOT_LOG2_MIN :
                (value > BAR2_SLOT_LOG2_MAX) ? BAR2_SLOT_LOG2_MAX : value;
          end
        end else if (offset == BAR4_SEG_LOG2_OFFSET) begin
          if (be[0]) begin
            value = data[4:0];
            lookup_page[port][word] = (value < BAR4_SEG_LOG2_MIN) ? BAR4_SEG_LOG2_MIN :
                (value > BAR4_SEG_LOG2_MAX) ? BAR4_SEG_LOG2_MAX : value;
          end
        end else if (offset == BAR2_ENABLE_OFFSET) begin
          lookup_page[port][word] = merge(lookup_page[port][word], data, be, 32'hF);
        end else if (offset == FW_ENABLE_OFFSET) begin
          lookup_page[port][word] = merge(lookup_page[port][word], data, be, 32'h1);
        end else begin
          lookup_page[port][word] = merge(lookup_page[port][word], data, be, FW_ENTRY_MASK);
        end
      end
      PAGE_SCHED: begin
        word = (offset - 'h2000) / 4;
        if (word < 4) begin
          if (be[0]) begin
            sched_page[port][word] = (data[3:0] == 0) ? 1 : data[3:0];
          end
        end else if (word < 8) begin
          sched_page[port][word] = merge(sched_page[port][word], data, be, 32'hFF);
        end else begin
          sched_page[port][word] = merge(sched_page[port][word], data, be, 32'hFFFF);
        end
      end
      PAGE_MSIX: begin
        if (offset < MSIX_TABLE_END) begin
          word = (offset - 'h3000) / 4;
          msix_table[port][word] = merge(msix_table[port][word], data, be, msix_field_mask(word));
        end
      end
      PAGE_DOORBELL: begin
        word = (offset - PEER_BLOCKS) / PEER_BLOCK_BYTES;
        case ((offset - PEER_BLOCKS) % PEER_BLOCK_BYTES)
          PEER_DB_MASK: db_mask[port][word] = merge(db_mask[port][word], data, be, '1);
          PEER_DB_VECTOR: db_vector[port][word] = merge(db_vector[port][word], data, be, DB_VECTOR_MASK);
          default: ;
        endcase
      end
      default: ;
    endcase
    return ERR_NONE;
  endfunction

  // value and defined bits of a bar0 word as the host of port reads it
  function void bar0_read(int port, int unsigned offset, output bit [31:0] value, output bit [31:0] defined,
                          output bit mapped);
    int unsigned page;
    int unsigned word;

    offset = offset & 'hFFFC;
    bar0_decode(port, offset, page, mapped);
    value = '0;
    defined = '1;
    if (!mapped) begin
      return;
    end
    case (page)
      PAGE_IDENTITY: begin
        case (offset)
          'h0: value = ID_VALUE;
          'h4: value = PORT_INFO_VALUE | port;
          'h8: begin
            value = lock(port);
            defined = 32'hFFFF_0EFF;
          end
          default: defined = '0;
        endcase
      end
      PAGE_LOOKUP: value = lookup_page[port][word_of(offset)];
      PAGE_SCHED: value = sched_page[port][(offset - 'h2000) / 4];

      // pending bits depend on when writes leave, and doorbells, messages and scratchpads have two writers
      // whose order is free, so the tests that use them check them
      PAGE_MSIX: begin
        if (offset < MSIX_TABLE_END) begin
          value = msix_table[port][(offset - 'h3000) / 4];
        end else if (offset == MSIX_PBA_LO) begin
          defined = '0;
        end
      end
      PAGE_DOORBELL: begin
        word = (offset - PEER_BLOCKS) / PEER_BLOCK_BYTES;
        case ((offset - PEER_BLOCKS) % PEER_BLOCK_BYTES)
          PEER_DB_MASK: value = db_mask[port][word];
          PEER_DB_VECTOR: value = db_vector[port][word];
          default: defined = '0;
        endcase
      end
      default: defined = '0;
    endcase
  endfunction

  static function bit [31:0] msix_field_mask(int unsigned word);
    case (word % 4)
      0: return 32'hFFFF_FFFC;
      3: return 32'h0000_0001;
      default: return '1;
    endcase
  endfunction

  // management access to the global space and to the bar0 copies
  function void mgmt_decode(int unsigned address, output int port, output int unsigned offset);
    address = address & 'hFFFFC;
    if (address >= GLOBAL_SPACE && address < MGMT_SPACE_END) begin
      port = address / GLOBAL_SPACE - 1;
      offset = address % GLOBAL_SPACE;
    end else begin
      port = -1;
      offset = address;
    end
  endfunction

  static function bit global_mapped(int unsigned offset, output bit modelled);
    int unsigned block_offset;
    modelled = 1'b1;
    if (offset < 'hC || (offset >= GLOBAL_PARTITION && offset < GLOBAL_PARTITION + 4 * NUM_PORTS) ||
        offset == GLOBAL_IRQ_ENABLE) begin
      return 1'b1;
    end
    modelled = 1'b0;
    if (offset == GLOBAL_IRQ_STATUS) begin
      return 1'b1;
    end
    if (offset >= GLOBAL_PORT_BLOCKS && offset < GLOBAL_PORT_BLOCKS + NUM_PORTS * PORT_BLOCK_BYTES) begin
      block_offset = (offset - GLOBAL_PORT_BLOCKS) % PORT_BLOCK_BYTES;
      modelled = block_offset <= BLOCK_LOCK;
      return (block_offset < BLOCK_ERR_HDR_END && block_offset != 'h4C) || block_offset >= BLOCK_CONTAIN_STATUS;
    end
    if (offset >= GLOBAL_COUNTERS && offset < GLOBAL_COUNTERS + NUM_PORTS * COUNTER_BLOCK_BYTES) begin
      block_offset = (offset - GLOBAL_COUNTERS) % COUNTER_BLOCK_BYTES;
      return block_offset >= 4 && block_offset <= 4 * LAST_ERROR_CODE;
    end

    // tracker counts, purge drops, bar0 drops, ecc injection and unanswered reads, whose values the
    // model does not keep
    if (offset >= GLOBAL_STATUS && offset < GLOBAL_STATUS + NUM_PORTS * STATUS_BLOCK_BYTES) begin
      return (offset - GLOBAL_STATUS) % STATUS_BLOCK_BYTES < STATUS_BLOCK_END;
    end

    // pair counters, counter 3 of each pair is a gap
    if (offset >= GLOBAL_STATS && offset < GLOBAL_STATS + NUM_PORTS * STATS_SOURCE_BYTES) begin
      block_offset = (offset - GLOBAL_STATS) % STATS_DEST_BYTES;
      return block_offset < 8 * STATS_COUNTERS;
    end
    return 1'b0;
  endfunction

  // a management write as executed; returns the response expected
  function int mgmt_write(int unsigned address, bit [31:0] data, bit [3:0] be);
    int port;
    int unsigned offset;
    int unsigned page;
    bit mapped;
    bit modelled;
    int unsigned block;
    int unsigned block_offset;

    mgmt_decode(address, port, offset);
    if (port >= 0) begin
      bar0_decode(port, offset, page, mapped);
      if (!mapped) begin
        return RESPONSE_SLVERR;
      end
      void'(bar0_write(port, MANAGEMENT, offset, data, be));
      return RESPONSE_OKAY;
    end
    if (!global_mapped(offset, modelled)) begin
      return RESPONSE_SLVERR;
    end
    if (offset >= GLOBAL_PARTITION && offset < GLOBAL_PARTITION + 4 * NUM_PORTS) begin
      partition[(offset - GLOBAL_PARTITION) / 4] = merge(partition[(offset - GLOBAL_PARTITION) / 4], data, be, 32'hF);
    end else if (offset == GLOBAL_IRQ_ENABLE) begin
      irq_enable = merge(irq_enable, data, be, IRQ_ENABLE_MASK);
    end else if (offset >= GLOBAL_PORT_BLOCKS && offset < GLOBAL_PORT_BLOCKS + NUM_PORTS * PORT_BLOCK_BYTES) begin
      block = (offset - GLOBAL_PORT_BLOCKS) / PORT_BLOCK_BYTES;
      block_offset = (offset - GLOBAL_PORT_BLOCKS) % PORT_BLOCK_BYTES;
      case (block_offset)
        // apertures change as a whole through the management staging register
        BLOCK_APERTURE_BASE_LO, BLOCK_APERTURE_LIMIT_LO: begin
          staging[MANAGEMENT][31:0] = merge(staging[MANAGEMENT][31:0], data, be, '1);
        end
        BLOCK_APERTURE_BASE_HI, BLOCK_APERTURE_LIMIT_HI: begin
          staging[MANAGEMENT][63:32] = merge(staging[MANAGEMENT][63:32], data, be, '1);
          port_block[block][block_offset/4-1] = staging[MANAGEMENT][31:0] & PAGE_ADDRESS_MASK;
          port_block[block][block_offset/4] = staging[MANAGEMENT][63:32];
        end
        default: begin
          if (block_offset < BLOCK_ERR_STATUS) begin
            port_block[block][block_offset/4] = merge(port_block[block][block_offset/4], data, be,
                                                      block_field_mask(block_offset));
          end
        end
      endcase
    end
    return RESPONSE_OKAY;
  endfunction

  static function bit [31:0] block_field_mask(int unsigned block_offset);
    case (block_offset)
      BLOCK_APERTURE_BASE_LO, BLOCK_APERTURE_LIMIT_LO: return PAGE_ADDRESS_MASK;
      BLOCK_APERTURE_BASE_HI, BLOCK_APERTURE_LIMIT_HI: return '1;
      'h10, 'h14, 'h18, 'h1C, 'h20, 'h24, 'h28, 'h2C: return 32'h3FF;
      'h30, 'h34, 'h38: return 32'h1FF;
      'h3C: return 32'hFF;
      'h40: return 32'hFFFF;
      'h44: return 32'h03FF_FFFF;
      BLOCK_LOCK: return 32'h3;
      default: return '0;
    endcase
  endfunction

  // value, defined bits and response of a management read
  function void mgmt_read(int unsigned address, output bit [31:0] value, output bit [31:0] defined,
                          output int response);
    int port;
    int unsigned offset;
    int unsigned page;
    bit mapped;
    bit modelled;
    int unsigned block;
    int unsigned block_offset;

    value = '0;
    defined = '0;
    response = RESPONSE_SLVERR;
    mgmt_decode(address, port, offset);
    if (port >= 0) begin
      bar0_read(port, offset, value, defined, mapped);
      if (mapped) begin
        response = RESPONSE_OKAY;
      end else begin
        defined = '0;
      end
      return;
    end
    if (!global_mapped(offset, modelled)) begin
      return;
    end
    response = RESPONSE_OKAY;
    if (!modelled) begin
      return;
    end
    defined = '1;
    if (offset < GLOBAL_PARTITION) begin
      value = (offset == 0) ? ID_VALUE : (offset == 4) ? VERSION_VALUE : CAPS_VALUE;
    end else if (offset < GLOBAL_PARTITION + 4 * NUM_PORTS) begin
      value = partition[(offset - GLOBAL_PARTITION) / 4];
    end else if (offset == GLOBAL_IRQ_ENABLE) begin
      value = irq_enable;
    end else begin
      block = (offset - GLOBAL_PORT_BLOCKS) / PORT_BLOCK_BYTES;
      block_offset = (offset - GLOBAL_PORT_BLOCKS) % PORT_BLOCK_BYTES;
      value = port_block[block][block_offset/4];
      if (block_offset == BLOCK_APERTURE_LIMIT_LO) begin
        value |= 32'hFFF;
      end
    end
  endfunction
endclass

class kntb_mgmt;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  virtual kntb_mgmt_if vif;
  kntb_ref_model model;
  semaphore lock;
  int unsigned valid_delay_max;
  int unsigned ready_percent;
  int unsigned writes;
  int unsigned reads;
  bit write_open;
  bit read_open;

  function new(virtual kntb_mgmt_if vif);
    this.vif = vif;
    lock = new(1);
    valid_delay_max = 3;
    ready_percent = 70;
    writes = 0;
    reads = 0;
    write_open = 1'b0;
    read_open = 1'b0;
  endfunction

  function void idle_signals();
    vif.awvalid = 1'b0;
    vif.awaddr = '0;
    vif.awprot = '0;
    vif.wvalid = 1'b0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.bready = 1'b0;
    vif.arvalid = 1'b0;
    vif.araddr = '0;
    vif.arprot = '0;
    vif.rready = 1'b0;
  endfunction

  // responses only come for an open access; nothing is ready in reset
  function void check_cycle(longint cycle);
    if (!vif.rst_n) begin
      if (vif.awready === 1'b1 || vif.wready === 1'b1 || vif.arready === 1'b1) begin
        kntb_error($sformatf("management cycle %0d: ready high while in reset", cycle));
      end
    end
    if (vif.bvalid === 1'b1 && !write_open) begin
      kntb_error($sformatf("management cycle %0d: write response without a write", cycle));
    end
    if (vif.rvalid === 1'b1 && !read_open) begin
      kntb_error($sformatf("management cycle %0d: read data without a read", cycle));
    end
  endfunction

  static function void decode_view(logic [AXIL_ADDR_W-1:0] addr, output int view, output int unsigned offset);
    if (addr < 20'h10000) begin
      view = -1;
      offset = int'(addr);
    end else begin
      view = int'(addr >> 16) - 1;
      offset = int'(addr & 20'hFFFF);
    end
  endfunction

  static function logic [AXIL_ADDR_W-1:0] port_address(int port, int unsigned offset);
    return AXIL_ADDR_W'(32'h10000 * (port + 1) + offset);
  endfunction

  task automatic settle();
    #(0.2ns);
  endtask

  task automatic write_resp(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [1:0] resp);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned waited;
    bit aw_done;
    bit w_done;
    int view;
    int unsigned offset;

    lock.get();
    aw_delay = $urandom_range(valid_delay_max);
    w_delay = $urandom_range(valid_delay_max);
    aw_done = 1'b0;
    w_done = 1'b0;
    waited = 0;
    write_open = 1'b1;

    // address and data in either order
    while (!(aw_done && w_done)) begin
      @(negedge vif.clk);
      vif.awvalid = !aw_done && waited >= aw_delay;
      vif.awaddr = addr;
      vif.wvalid = !w_done && waited >= w_delay;
      vif.wdata = data;
      vif.wstrb = strb;
      vif.bready = kntb_controller::percent(ready_percent);
      settle();
      if (vif.bvalid === 1'b1 && !(aw_done && w_done)) begin
        kntb_error($sformatf("management write to %h answered before its address and data were taken", addr));
      end
      aw_done |= vif.awvalid && vif.awready === 1'b1;
      w_done |= vif.wvalid && vif.wready === 1'b1;
      waited++;
    end

    // response
    forever begin
      @(negedge vif.clk);
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.bready = kntb_controller::percent(ready_percent);
      settle();
      if (vif.bvalid === 1'b1 && vif.bready) begin
        resp = vif.bresp;
        break;
      end
    end
    if (resp == RESP_OKAY && model != null) begin
      decode_view(addr, view, offset);
      model.reg_write(view, offset, data, strb);
    end
    @(negedge vif.clk);
    vif.bready = 1'b0;
    write_open = 1'b0;
    writes++;
    lock.put();
  endtask

  task automatic read_resp(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned ar_delay;
    int unsigned waited;
    bit ar_done;

    lock.get();
    ar_delay = $urandom_range(valid_delay_max);
    ar_done = 1'b0;
    waited = 0;
    read_open = 1'b1;
    while (!ar_done) begin
      @(negedge vif.clk);
      vif.arvalid = waited >= ar_delay;
      vif.araddr = addr;
      vif.rready = kntb_controller::percent(ready_percent);
      settle();
      if (vif.rvalid === 1'b1) begin
        kntb_error($sformatf("management read of %h answered before its address was taken", addr));
      end
      ar_done = vif.arvalid && vif.arready === 1'b1;
      waited++;
    end
    forever begin
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
      vif.rready = kntb_controller::percent(ready_percent);
      settle();
      if (vif.rvalid === 1'b1 && vif.rready) begin
        data = vif.rdata;
        resp = vif.rresp;
        break;
      end
    end
    @(negedge vif.clk);
    vif.rready = 1'b0;
    read_open = 1'b0;
    reads++;
    lock.put();
  endtask

  task automatic write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    write_resp(addr, data, strb, resp);
    if (resp != RESP_OKAY) begin
      kntb_error($sformatf("management write of %h to %h got response %0d", data, addr, resp));
    end
  endtask

  task automatic read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    if (resp != RESP_OKAY) begin
      kntb_error($sformatf("management read of %h got response %0d", addr, resp));
    end
  endtask

  task automatic read_expect(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask = '1,
                             input string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      kntb_error($sformatf("management read of %s at %h: %h, expected %h (mask %h)", what, addr, data, expected,
                           mask));
    end
  endtask

  // bar0 view of a port
  task automatic port_write(int port, int unsigned offset, logic [31:0] data);
    write(port_address(port, offset), data);
  endtask

  task automatic port_read(int port, int unsigned offset, output logic [31:0] data);
    read(port_address(port, offset), data);
  endtask

  // partitions and apertures
  task automatic partition(int source, logic [NUM_PORTS-1:0] destinations);
    write(AXIL_ADDR_W'(32'h10 + 4 * source), 32'(destinations));
  endtask

  task automatic aperture(int port, longint unsigned base, longint unsigned limit);
    write(AXIL_ADDR_W'(port_block(port) + 32'h00), base[31:0] & 32'hFFFF_F000);
    write(AXIL_ADDR_W'(port_block(port) + 32'h04), base[63:32]);
    write(AXIL_ADDR_W'(port_block(port) + 32'h08), limit[31:0] & 32'hFFFF_F000);
    write(AXIL_ADDR_W'(port_block(port) + 32'h0C), limit[63:32]);
  endtask

  static function int unsigned port_block(int port);
    return 32'h100 + 32'h80 * port;
  endfunction

  // translation
  task automatic bar2_window(int port, int slot, longint unsigned base);
    port_write(port, 32'h1800 + 8 * slot, base[31:0] & 32'hFFF0_0000);
    port_write(port, 32'h1804 + 8 * slot, base[63:32]);
  endtask

  task automatic bar2_enable(int port, logic [NUM_PORTS-1:0] slots);
    port_write(port, 32'h1824, 32'(slots));
  endtask

  task automatic bar2_slot_log2(int port, int unsigned value);
    port_write(port, 32'h1820, value);
  endtask

  task automatic bar4_segment_log2(int port, int unsigned value);
    port_write(port, 32'h1828, value);
  endtask

  static function logic [31:0] segment_low(bit valid, int peer, longint unsigned base);
    return (base[31:0] & 32'hFFFF_F000) | (32'(peer & 3) << 4) | 32'(valid);
  endfunction

  task automatic segment(int port, int index, int peer, longint unsigned base, bit valid = 1'b1);
    port_write(port, 32'h1000 + 8 * index, segment_low(valid, peer, base));
    port_write(port, 32'h1004 + 8 * index, base[63:32]);
  endtask

  // firewall
  task automatic firewall_enable(int port, bit enable);
    port_write(port, 32'h1830, 32'(enable));
  endtask

  task automatic firewall_entry(int port, int index, kntb_fw_mode_e mode, logic [15:0] id, logic [7:0] bus_last = 0);
    port_write(port, 32'h1900 + 4 * index, (32'(mode) << 24) | (32'(bus_last) << 16) | 32'(id));
  endtask

  // scheduling toward a destination
  task automatic weight(int destination, int source, int unsigned value);
    port_write(destination, 32'h2000 + 4 * source, value);
  endtask

  task automatic bucket(int destination, int source, int unsigned rate, int unsigned depth);
    port_write(destination, 32'h2010 + 4 * source, rate);
    port_write(destination, 32'h2020 + 4 * source, depth);
  endtask

  // buffer limits and containment settings
  task automatic dest_cap(int port, int destination, int unsigned cells);
    write(AXIL_ADDR_W'(port_block(port) + 32'h10 + 4 * destination), cells);
  endtask

  task automatic split_pool(int port, int unsigned cells);
    write(AXIL_ADDR_W'(port_block(port) + 32'h2C), cells);
  endtask

  task automatic stall_threshold(int port, int unsigned value);
    write(AXIL_ADDR_W'(port_block(port) + 32'h40), value);
  endtask

  task automatic timeout_cycles(int port, int unsigned value);
    write(AXIL_ADDR_W'(port_block(port) + 32'h44), value);
  endtask

  task automatic set_lock(int port, logic [1:0] bits);
    write(AXIL_ADDR_W'(port_block(port) + 32'h48), 32'(bits));
  endtask

  // containment of a port
  localparam int unsigned CONTAIN_STATUS = 32'h70;
  localparam int unsigned CONTAIN_RELEASE = 32'h74;
  localparam int unsigned CONTAIN_FENCED_BIT = 0;
  localparam int unsigned CONTAIN_PURGE_DONE_BIT = 2;
  localparam int unsigned CONTAIN_RELEASE_HELD_BIT = 3;

  task automatic contain_status(int port, output logic [31:0] status);
    read(AXIL_ADDR_W'(port_block(port) + CONTAIN_STATUS), status);
  endtask

  task automatic contain_release(int port);
    write(AXIL_ADDR_W'(port_block(port) + CONTAIN_RELEASE), 32'h1);
  endtask

  // per-port status and test block
  localparam int unsigned STATUS_BLOCKS = 32'h3000;
  localparam int unsigned STATUS_BLOCK_BYTES = 32'h40;
  localparam int unsigned TRK_COUNT = 32'h0;
  localparam int unsigned PURGE_DROPS = 32'h4;
  localparam int unsigned BAR0_DROPS = 32'h8;
  localparam int unsigned ECC_INJECT = 32'hC;

  static function logic [AXIL_ADDR_W-1:0] status_address(int port, int unsigned offset);
    return AXIL_ADDR_W'(STATUS_BLOCKS + STATUS_BLOCK_BYTES * port + offset);
  endfunction

  // allocated entries in bits 8:0, quarantined ones in bits 24:16
  task automatic trk_count(int port, output logic [31:0] value, output logic [1:0] resp);
    read_resp(status_address(port, TRK_COUNT), value, resp);
  endtask

  // pair counters, the low word first because its read latches the high word
  task automatic pair_counter(int source, int destination, int counter, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    read(AXIL_ADDR_W'(32'h2000 + 32'h80 * source + 32'h20 * destination + 8 * counter), low);
    read(AXIL_ADDR_W'(32'h2004 + 32'h80 * source + 32'h20 * destination + 8 * counter), high);
    value = {high[15:0], low};
  endtask

  task automatic irq_status(output logic [31:0] status);
    read(AXIL_ADDR_W'(32'h20), status);
  endtask

  task automatic irq_clear(logic [31:0] bits);
    write(AXIL_ADDR_W'(32'h20), bits);
  endtask

  // first-error capture
  task automatic error_status(int port, output logic [31:0] status);
    read(AXIL_ADDR_W'(port_block(port) + 32'h50), status);
  endtask

  task automatic error_clear(int port);
    write(AXIL_ADDR_W'(port_block(port) + 32'h50), 32'h1);
  endtask

  task automatic error_header(int port, output logic [31:0] words[6]);
    for (int i = 0; i < 6; i++) begin
      read(AXIL_ADDR_W'(port_block(port) + 32'h54 + 4 * i), words[i]);
    end
  endtask

  task automatic error_count(int port, int code, output logic [31:0] count);
    read(AXIL_ADDR_W'(32'h1000 + 32'h40 * port + 4 * code), count);
  endtask

  task automatic error_count_clear(int port, int code);
    write(AXIL_ADDR_W'(32'h1000 + 32'h40 * port + 4 * code), 32'h0);
  endtask

  // management interrupt
  localparam int unsigned IRQ_STATUS = 32'h20;
  localparam int unsigned IRQ_ENABLE = 32'h24;

  task automatic irq_enable(logic [31:0] bits);
    write(AXIL_ADDR_W'(IRQ_ENABLE), bits);
  endtask

  // pair counters, low word first so that the high word belongs to the same moment
  localparam int unsigned STATS = 32'h2000;

  static function logic [AXIL_ADDR_W-1:0] stats_address(int source, int destination, int counter);
    return AXIL_ADDR_W'(STATS + 32'h80 * source + 32'h20 * destination + 8 * counter);
  endfunction

  task automatic stats_read(int source, int destination, int counter, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    read(stats_address(source, destination, counter), low);
    read(stats_address(source, destination, counter) + 4, high);
    if (high[31:16] != 0) begin
      kntb_error($sformatf("STATS_HI(%0d, %0d, %0d) has bits above 47 set: %h", source, destination, counter, high));
    end
    value = {16'h0, high[15:0], low};
  endtask

  // a read compared with the register model, response included
  task automatic read_check(logic [AXIL_ADDR_W-1:0] addr, input string what = "");
    logic [31:0] data;
    logic [1:0] resp;
    bit [31:0] value;
    bit [31:0] defined;
    int expected;
    read_resp(addr, data, resp);
    if (model == null) begin
      return;
    end
    expected = model.predict_mgmt_read(addr, value, defined);
    if (expected >= 0 && resp != 2'(expected)) begin
      kntb_error($sformatf("management read of %s at %h: response %0d, expected %0d", what, addr, resp, expected));
    end else if (resp == RESP_OKAY && ((data ^ value) & defined) != 0) begin
      kntb_error($sformatf("management read of %s at %h: %h, expected %h (defined bits %h)", what, addr, data, value,
                           defined));
    end
  endtask
endclass

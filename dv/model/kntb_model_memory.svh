// possible final contents of host memory, one 4 KB page at a time
class kntb_model_page;
  localparam int unsigned BYTES = 4096;

  bit [NUM_PORTS-1:0] written[BYTES];
  bit any_value[BYTES];
  byte unsigned value[NUM_PORTS][BYTES];
  int unsigned serial[NUM_PORTS][BYTES];

  function new();
    for (int index = 0; index < BYTES; index++) begin
      written[index] = '0;
      any_value[index] = 1'b0;
    end
  endfunction
endclass

// the last value each source wrote is kept for every byte. A write replaces its own source's value and
// every other source's value that was delivered before the write arrived, because the destination applies
// the writes of its link in order.
class kntb_model_memory;
  kntb_model_page pages[NUM_PORTS][longint unsigned];
  longint unsigned bytes_checked;

  function new();
    bytes_checked = 0;
  endfunction

  function kntb_model_page page_of(int port, longint unsigned address, bit create);
    longint unsigned number;
    number = address >> PAGE_LOG2;
    if (!pages[port].exists(number)) begin
      if (!create) begin
        return null;
      end
      pages[port][number] = new();
    end
    return pages[port][number];
  endfunction

  // delivered[r] is the serial of the last write that source r delivered to port
  function void write_byte(int port, int source, int unsigned serial, longint unsigned address, byte unsigned data,
                           bit certain, int unsigned delivered[NUM_PORTS]);
    kntb_model_page page;
    int unsigned index;

    page = page_of(port, address, 1'b1);
    index = address % kntb_model_page::BYTES;
    if (!certain) begin
      page.any_value[index] = 1'b1;
      return;
    end
    for (int other = 0; other < NUM_PORTS; other++) begin
      if (other != source && page.written[index][other] && page.serial[other][index] <= delivered[other]) begin
        page.written[index][other] = 1'b0;
      end
    end
    page.written[index][source] = 1'b1;
    page.value[source][index] = data;
    page.serial[source][index] = serial;
  endfunction

  // 0 when the byte was never written through the bridge, 1 when data is possible, -1 otherwise
  function int check_byte(int port, longint unsigned address, byte unsigned data, output string expected);
    kntb_model_page page;
    int unsigned index;

    expected = "";
    page = page_of(port, address, 1'b0);
    if (page == null) begin
      return 0;
    end
    index = address % kntb_model_page::BYTES;
    if (page.any_value[index]) begin
      return 1;
    end
    if (page.written[index] == '0) begin
      return 0;
    end
    bytes_checked++;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (page.written[index][source]) begin
        if (page.value[source][index] == data) begin
          return 1;
        end
        expected = {expected, $sformatf(" %02h from port %0d", page.value[source][index], source)};
      end
    end
    return -1;
  endfunction

  // a contained host loses what it held
  function void forget(int port);
    pages[port].delete();
  endfunction

  function bit tracked(int port, longint unsigned address);
    kntb_model_page page;
    int unsigned index;
    page = page_of(port, address, 1'b0);
    if (page == null) begin
      return 1'b0;
    end
    index = address % kntb_model_page::BYTES;
    return !page.any_value[index] && page.written[index] != '0;
  endfunction
endclass

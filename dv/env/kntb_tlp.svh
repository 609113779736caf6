class kntb_tlp;
  kntb_tlp_hdr_t hdr;
  kntb_bar_hit_t bar_hit;
  byte unsigned payload[$];
  int port;
  longint cycle;
  longint start_cycle;

  function new();
    hdr = '0;
    bar_hit = '0;
    port = 0;
    cycle = 0;
    start_cycle = 0;
  endfunction

  // dws of the length field, with 0 meaning 1024
  function int unsigned length_dws();
    return (hdr.length == '0) ? 1024 : int'(hdr.length);
  endfunction

  function bit has_data();
    return tlp_has_data(hdr.tlp_type);
  endfunction

  function kntb_class_e tlp_class_of();
    return tlp_class(hdr.tlp_type);
  endfunction

  function bit is_request();
    return !(hdr.tlp_type inside {TLP_CPL, TLP_CPLD});
  endfunction

  // bytes a request covers, per the byte count rules of the pcie base specification
  function int unsigned byte_count();
    int unsigned dws;
    int unsigned head_gap;
    int unsigned tail_gap;

    dws = length_dws();
    if (dws == 1) begin
      casez (hdr.first_be)
        4'b1??1: return 4;
        4'b01?1: return 3;
        4'b1?10: return 3;
        4'b0011: return 2;
        4'b0110: return 2;
        4'b1100: return 2;
        default: return 1;
      endcase
    end

    head_gap = first_be_gap(hdr.first_be);
    tail_gap = last_be_gap(hdr.last_be);
    return dws * 4 - head_gap - tail_gap;
  endfunction

  // address of the first enabled byte
  function longint unsigned first_byte_addr();
    longint unsigned base;
    base = longint'(hdr.addr) & ~longint'(3);
    if (length_dws() == 1 && hdr.first_be == '0) begin
      return base;
    end
    return base + first_be_gap(hdr.first_be);
  endfunction

  static function int unsigned first_be_gap(logic [3:0] be);
    casez (be)
      4'b???1: return 0;
      4'b??10: return 1;
      4'b?100: return 2;
      4'b1000: return 3;
      default: return 0;
    endcase
  endfunction

  static function int unsigned last_be_gap(logic [3:0] be);
    casez (be)
      4'b1???: return 0;
      4'b01??: return 1;
      4'b001?: return 2;
      4'b0001: return 3;
      default: return 0;
    endcase
  endfunction

  // payload bytes the tlp carries on the wire
  function int unsigned wire_bytes();
    return has_data() ? length_dws() * 4 : 0;
  endfunction

  function kntb_tlp copy();
    kntb_tlp other;
    other = new();
    other.hdr = hdr;
    other.bar_hit = bar_hit;
    other.payload = payload;
    other.port = port;
    other.cycle = cycle;
    other.start_cycle = start_cycle;
    return other;
  endfunction

  function string sprint();
    string text;
    text = $sformatf("port %0d cycle %0d %s", port, cycle, hdr.tlp_type.name());
    if (is_request()) begin
      text = {text, $sformatf(" addr %h rid %h tag %h len %0d be %b/%b", hdr.addr, hdr.requester_id,
                              hdr.tag, hdr.length, hdr.first_be, hdr.last_be)};
      text = {text, $sformatf(" bar %b", bar_hit)};
    end else begin
      text = {text, $sformatf(" rid %h tag %h cid %h %s bc %0d la %h len %0d", hdr.requester_id,
                              hdr.tag, hdr.completer_id, hdr.cpl_status.name(), hdr.byte_count,
                              hdr.lower_addr, hdr.length)};
    end
    if (hdr.poisoned) begin
      text = {text, " poisoned"};
    end
    if (hdr.attr != '0) begin
      text = {text, $sformatf(" attr %b", hdr.attr)};
    end
    if (payload.size() > 0) begin
      text = {text, $sformatf(" data[%0d] %02h..", payload.size(), payload[0])};
    end
    return text;
  endfunction
endclass

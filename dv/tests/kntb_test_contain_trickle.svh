// as the withheld case, with the reads of hosts 2 and 3 interleaved in the tracker of port 1, and host 2 returning
// one completion header credit every 1,000 cycles while it holds the rest. Host 2 then never goes 1,024 cycles
// without a free place for its CAs, and host 3 must still get every CA within the containment limit
class kntb_test_contain_trickle_cas extends kntb_test_contain_withheld_cas;
  localparam int unsigned TRICKLE_PERIOD = 1000;

  // cycles after reset
  localparam longint MIXED_FIRST = 5128;
  localparam longint MIXED_LAST = 5440;
  localparam longint REQUESTER_OFFSET_CYCLES = 3;

  bit trickling;
  int unsigned trickled;
  longint last_trickle;

  function new(kntb_port_event_e kind = EVENT_LINK_DOWN);
    super.new(kind);
  endfunction

  virtual function string describe();
    return $sformatf("%s of port %0d while host %0d returns one completion credit every %0d cycles", kind.name(),
                     COMPLETER, WITHHOLDER, TRICKLE_PERIOD);
  endfunction

  virtual task send_all_reads(string what);
    wait_until(MIXED_FIRST, what);
    fork
      send_reads(WITHHOLDER, BAR_2, WITHHOLDER_OFFSET, WITHHOLDER_READS, MIXED_FIRST, MIXED_LAST, withheld_reads);
      send_reads(REQUESTER, BAR_4, REQUESTER_OFFSET, REQUESTER_READS, MIXED_FIRST + REQUESTER_OFFSET_CYCLES,
                 MIXED_LAST - REQUESTER_OFFSET_CYCLES, requester_reads);
    join
  endtask

  // the controller of host 2 keeps granting but consumes nothing, and one completion is taken from its sink per
  // period here, so host 2 is never 1,024 cycles without a free place once it holds completions
  virtual task withhold_credits();
    kntb_controller host_side;
    host_side = env.controller[WITHHOLDER];
    host_side.consume_percent[CLS_CPL] = 0;
    trickling = 1'b1;
    trickled = 0;
    last_trickle = -1;
    fork
      while (trickling) begin
        wait_cycles(TRICKLE_PERIOD);
        if (!trickling || host_side.sink[CLS_CPL].size() == 0) begin
          continue;
        end
        trickle_one(host_side);
      end
    join_none
  endtask

  function void trickle_one(kntb_controller host_side);
    kntb_tlp tlp;
    tlp = host_side.sink[CLS_CPL].pop_front();
    if (host_side.void_hdr[CLS_CPL] > 0) begin
      host_side.void_hdr[CLS_CPL] -= 1;
      return;
    end
    host_side.return_hdr[CLS_CPL] += 1;
    host_side.return_data[CLS_CPL] += kntb_controller::credit_data(tlp);
    trickled++;
    last_trickle = env.cycle;
  endfunction

  virtual task return_credits();
    trickling = 1'b0;
    env.controller[WITHHOLDER].consume_percent[CLS_CPL] = 100;
    $display("host %0d returned %0d completion header credits one at a time before cycle %0d, the last at cycle %0d",
             WITHHOLDER, trickled, env.cycle - env.release_cycle,
             (last_trickle < 0) ? -1 : last_trickle - env.release_cycle);
    if (trickled == 0) begin
      kntb_error($sformatf("host %0d returned no completion credit while it held the rest", WITHHOLDER));
    end
  endtask
endclass

class kntb_test_contain_trickle_cas_flr extends kntb_test_contain_trickle_cas;
  function new();
    super.new(EVENT_FLR);
  endfunction
endclass

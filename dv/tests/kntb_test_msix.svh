// send order of vectors pending under the function mask
class kntb_test_msix_order extends kntb_test_doorbell_base;
  // vector sent last, -1 before the first send
  int last_sent;

  localparam int RECEIVER = 0;
  localparam int REMAPPED_PEER = 3;
  localparam int unsigned REMAP_BELL = 20;
  localparam int unsigned REMAP_MESSAGE = 21;
  localparam int unsigned REMAP_EMPTY = 22;
  localparam int unsigned ROUNDS = 4;

  // events of one round and the vectors they raise at the receiver
  task automatic raise_events(ref logic [31:0] raised);
    int peer_port;
    for (int n = 0; n < 3; n++) begin
      peer_port = 1 + $urandom_range(NUM_PORTS - 2);
      if (kntb_controller::percent(50)) begin
        reg_write(peer_port, peer(RECEIVER, DB_OUT), $urandom() | 32'h1);
        raised[(peer_port == REMAPPED_PEER) ? REMAP_BELL : bell_vector(peer_port)] = 1'b1;
      end else begin
        // a message raises only while it is empty, so the receiver acknowledges it first
        reg_write(RECEIVER, peer(peer_port, MSG_STATUS), 32'h100);
        reg_write(peer_port, peer(RECEIVER, MSG_OUT), $urandom());
        raised[(peer_port == REMAPPED_PEER) ? REMAP_MESSAGE : message_vector(peer_port)] = 1'b1;
      end
    end
  endtask

  virtual task body();
    logic [31:0] raised;
    int unsigned previous_counts[32];
    int unsigned count;
    int last_index;
    int expected_order[$];
    int seen_order[$];
    int unsigned log_start;

    last_sent = -1;
    env.program_default();
    wait_credits();
    program_vectors(RECEIVER, 32'hFFFF_FFFF);
    reg_write(RECEIVER, peer(REMAPPED_PEER, DB_VECTOR), REMAP_BELL | (REMAP_MESSAGE << 8) | (REMAP_EMPTY << 16));
    reg_expect(RECEIVER, peer(REMAPPED_PEER, DB_VECTOR), REMAP_BELL | (REMAP_MESSAGE << 8) | (REMAP_EMPTY << 16),
               "vector map written by the receiver");

    for (int round = 0; round < ROUNDS; round++) begin
      msix_config(RECEIVER, 1'b1, 1'b1);
      wait_cycles(4);
      for (int v = 0; v < 32; v++) begin
        previous_counts[v] = interrupts(RECEIVER, v, last_index);
      end
      log_start = env.host[RECEIVER].write_log.size();
      raised = '0;
      raise_events(raised);
      wait_hosts_idle();
      wait_cycles(INTERRUPT_SETTLE);
      reg_expect(RECEIVER, MSIX_PBA_LO, raised, $sformatf("round %0d, pending bits under the function mask", round));
      if (env.host[RECEIVER].write_log.size() != log_start) begin
        kntb_error($sformatf("round %0d: an interrupt write left under the function mask", round));
      end

      // one write per raised vector, round robin from the vector above the one sent last
      msix_config(RECEIVER, 1'b1, 1'b0);
      expected_order.delete();
      for (int n = 1; n <= 32; n++) begin
        if (raised[(last_sent + n + 32) % 32]) begin
          expected_order.push_back((last_sent + n + 32) % 32);
        end
      end
      if (expected_order.size() > 0) begin
        last_sent = expected_order[$];
      end
      for (int v = 0; v < 32; v++) begin
        expect_interrupts(RECEIVER, v, previous_counts[v] + raised[v], $sformatf("round %0d, vector %0d", round, v));
      end
      seen_order.delete();
      for (int i = log_start; i < env.host[RECEIVER].write_log.size(); i++) begin
        for (int v = 0; v < 32; v++) begin
          if (env.host[RECEIVER].write_log[i].hdr.addr == msi_address(v)) begin
            seen_order.push_back(v);
          end
        end
      end
      if (seen_order != expected_order) begin
        kntb_error($sformatf("round %0d: vectors sent in the order %p, expected %p", round, seen_order,
                             expected_order));
      end
      reg_expect(RECEIVER, MSIX_PBA_LO, 32'h0, $sformatf("round %0d, pending bits after the sends", round));
    end
  endtask
endclass

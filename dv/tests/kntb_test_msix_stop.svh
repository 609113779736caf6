// host x holds its ready low while the bridge has credits for three long writes and the interrupt write of the
// doorbell rung behind them, so egress x takes all four and waits. x takes a function-level reset as it raises
// ready again: the write in progress is finished, and the interrupt write must be removed, counted once in
// PURGE_DROPS.MSIX and never reach x, also not after the release
class kntb_test_msix_stop_drop extends kntb_test_drops_base;
  localparam int RINGER = 0;
  localparam int unsigned WRITE_BYTES = 512;
  localparam int unsigned WRITES = 3;
  localparam int unsigned TAKE_CYCLES = 400;
  localparam int unsigned AFTER_RELEASE = 2000;

  virtual function void configure();
    env.controller[FENCED].tx_hdr_capacity[CLS_P] = 0;
    env.controller[FENCED].tx_data_capacity[CLS_P] = 0;
  endfunction

  task automatic program_table();
    msix_config(FENCED, 1'b1, 1'b0);
    env.model.allow_interrupts(FENCED, MSI_BASE, MSI_WINDOW);
    env.host[FENCED].record_writes = 1'b1;
    for (int v = 0; v < 32; v++) begin
      env.mgmt.port_write(FENCED, MSIX_TABLE + 16 * v, msi_address(v));
      env.mgmt.port_write(FENCED, MSIX_TABLE + 16 * v + 4, 32'h0);
      env.mgmt.port_write(FENCED, MSIX_TABLE + 16 * v + 8, msi_data(FENCED, v));
      env.mgmt.port_write(FENCED, MSIX_TABLE + 16 * v + 12, 32'h0);
    end
  endtask

  virtual task body();
    byte unsigned data[$];
    longint unsigned sent_before;
    longint seen_cycle;
    int unsigned bar0_drops;
    int unsigned msix_drops;
    int unsigned read_drops;
    string what;

    what = "interrupt write taken by the egress when its host stops";
    env.program_default();
    wait_credits();
    program_table();
    clear_drops(FENCED);
    wait_hosts_idle();

    // credits for the writes and the interrupt write, and no ready
    env.controller[FENCED].ready_percent = 0;
    env.controller[FENCED].return_hdr[CLS_P] += WRITES + 1;
    env.controller[FENCED].return_data[CLS_P] += WRITES * WRITE_BYTES / 16 + 1;
    sent_before = env.controller[FENCED].tx_monitor.tlp_count;
    for (int n = 0; n < WRITES; n++) begin
      random_bytes(WRITE_BYTES, data);
      void'(env.host[RINGER].write(BAR_2, env.bar2_offset(FENCED, WRITE_BYTES * n), data));
    end
    reg_write(RINGER, peer(FENCED, DB_OUT), 32'h1);
    wait_cycles(TAKE_CYCLES);
    if (env.controller[FENCED].tx_monitor.tlp_count != sent_before || env.model.interrupt_writes[FENCED] != 0) begin
      kntb_error($sformatf("%s: host %0d received a tlp while its ready was low", what, FENCED));
    end

    skip_memory[FENCED] = 1'b1;
    env.controller[FENCED].ready_percent = 100;
    env.port_event(FENCED, EVENT_FLR);
    env.wait_purge_done(FENCED, PURGE_LIMIT, seen_cycle);
    if (seen_cycle < 0) begin
      kntb_error($sformatf("%s: port %0d did not report contained", what, FENCED));
    end
    read_counters(FENCED, bar0_drops, msix_drops, read_drops);
    $display("%s: %0d tlps reached host %0d, %0d of them interrupt writes, PURGE_DROPS.MSIX %0d, READ_CPL %0d", what,
             env.controller[FENCED].tx_monitor.tlp_count - sent_before, FENCED, env.model.interrupt_writes[FENCED],
             msix_drops, read_drops);
    if (env.controller[FENCED].tx_monitor.tlp_count - sent_before >= WRITES) begin
      kntb_error($sformatf("%s: %0d tlps started toward host %0d after the event, so the interrupt write was not waiting",
                           what, env.controller[FENCED].tx_monitor.tlp_count - sent_before, FENCED));
    end
    if (msix_drops != 1 || read_drops != 0 || bar0_drops != 0) begin
      kntb_error($sformatf("%s: PURGE_DROPS.MSIX %0d, READ_CPL %0d and BAR0_DROPS %0d, expected 1, 0 and 0", what,
                           msix_drops, read_drops, bar0_drops));
    end

    env.release_port(FENCED);
    wait_cycles(AFTER_RELEASE);
    if (env.model.interrupt_writes[FENCED] != 0) begin
      kntb_error($sformatf("%s: %0d interrupt writes reached host %0d", what, env.model.interrupt_writes[FENCED],
                           FENCED));
    end
    read_counters(FENCED, bar0_drops, msix_drops, read_drops);
    if (msix_drops != 1) begin
      kntb_error($sformatf("%s: PURGE_DROPS.MSIX reads %0d after the release, 1 expected", what, msix_drops));
    end
  endtask
endclass

module kntb_tb;
  import kntb_pkg::*;
  import kntb_tb_pkg::*;
  import kntb_test_pkg::*;

  // 575 MHz
  localparam realtime HALF_PERIOD = 0.8696ns;

  kntb_sys_if sys ();
  kntb_port_if port_if[NUM_PORTS] (
    .clk(sys.clk),
    .rst_n(sys.rst_n)
  );
  kntb_mgmt_if mgmt_if (
    .clk(sys.clk),
    .rst_n(sys.rst_n)
  );

  logic [NUM_PORTS-1:0] ctl_ntb_rx_valid;
  kntb_beat_t [NUM_PORTS-1:0] ctl_ntb_rx_data;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_sop;
  kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_hdr;
  kntb_bar_hit_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ctl_ntb_rx_bar_hit;
  kntb_credit_inc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ntb_ctl_rx_credit;
  logic [NUM_PORTS-1:0] ntb_ctl_tx_valid;
  kntb_beat_t [NUM_PORTS-1:0] ntb_ctl_tx_data;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_sop;
  kntb_tlp_hdr_t [NUM_PORTS-1:0][NUM_SLOTS-1:0] ntb_ctl_tx_hdr;
  logic [NUM_PORTS-1:0] ctl_ntb_tx_ready;
  kntb_credit_inc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit;
  kntb_credit_infinite_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] ctl_ntb_tx_credit_infinite;
  kntb_port_cfg_t [NUM_PORTS-1:0] ctl_ntb_port_cfg;
  logic [NUM_PORTS-1:0] ctl_ntb_link_up;
  logic [NUM_PORTS-1:0] ctl_ntb_hot_reset;
  logic [NUM_PORTS-1:0] ctl_ntb_flr;
  logic [NUM_PORTS-1:0] ntb_ctl_flr_done;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign ctl_ntb_rx_valid[p] = port_if[p].rx_valid;
    assign ctl_ntb_rx_data[p] = port_if[p].rx_data;
    assign ctl_ntb_rx_sop[p] = port_if[p].rx_sop;
    assign ctl_ntb_rx_hdr[p] = port_if[p].rx_hdr;
    assign ctl_ntb_rx_bar_hit[p] = port_if[p].rx_bar_hit;
    assign port_if[p].rx_credit = ntb_ctl_rx_credit[p];
    assign port_if[p].tx_valid = ntb_ctl_tx_valid[p];
    assign port_if[p].tx_data = ntb_ctl_tx_data[p];
    assign port_if[p].tx_sop = ntb_ctl_tx_sop[p];
    assign port_if[p].tx_hdr = ntb_ctl_tx_hdr[p];
    assign ctl_ntb_tx_ready[p] = port_if[p].tx_ready;
    assign ctl_ntb_tx_credit[p] = port_if[p].tx_credit;
    assign ctl_ntb_tx_credit_infinite[p] = port_if[p].tx_credit_infinite;
    assign ctl_ntb_port_cfg[p] = port_if[p].port_cfg;
    assign ctl_ntb_link_up[p] = port_if[p].link_up;
    assign ctl_ntb_hot_reset[p] = port_if[p].hot_reset;
    assign ctl_ntb_flr[p] = port_if[p].flr;
    assign port_if[p].flr_done = ntb_ctl_flr_done[p];
  end

  kntb_top dut (
    .clk(sys.clk),
    .rst_n(sys.rst_n),
    .ctl_ntb_rx_valid(ctl_ntb_rx_valid),
    .ctl_ntb_rx_data(ctl_ntb_rx_data),
    .ctl_ntb_rx_sop(ctl_ntb_rx_sop),
    .ctl_ntb_rx_hdr(ctl_ntb_rx_hdr),
    .ctl_ntb_rx_bar_hit(ctl_ntb_rx_bar_hit),
    .ntb_ctl_rx_credit(ntb_ctl_rx_credit),
    .ntb_ctl_tx_valid(ntb_ctl_tx_valid),
    .ntb_ctl_tx_data(ntb_ctl_tx_data),
    .ntb_ctl_tx_sop(ntb_ctl_tx_sop),
    .ntb_ctl_tx_hdr(ntb_ctl_tx_hdr),
    .ctl_ntb_tx_ready(ctl_ntb_tx_ready),
    .ctl_ntb_tx_credit(ctl_ntb_tx_credit),
    .ctl_ntb_tx_credit_infinite(ctl_ntb_tx_credit_infinite),
    .ctl_ntb_port_cfg(ctl_ntb_port_cfg),
    .ctl_ntb_link_up(ctl_ntb_link_up),
    .ctl_ntb_hot_reset(ctl_ntb_hot_reset),
    .ctl_ntb_flr(ctl_ntb_flr),
    .ntb_ctl_flr_done(ntb_ctl_flr_done),
    .mgmt_ntb_awvalid(mgmt_if.awvalid),
    .ntb_mgmt_awready(mgmt_if.awready),
    .mgmt_ntb_awaddr(mgmt_if.awaddr),
    .mgmt_ntb_awprot(mgmt_if.awprot),
    .mgmt_ntb_wvalid(mgmt_if.wvalid),
    .ntb_mgmt_wready(mgmt_if.wready),
    .mgmt_ntb_wdata(mgmt_if.wdata),
    .mgmt_ntb_wstrb(mgmt_if.wstrb),
    .ntb_mgmt_bvalid(mgmt_if.bvalid),
    .mgmt_ntb_bready(mgmt_if.bready),
    .ntb_mgmt_bresp(mgmt_if.bresp),
    .mgmt_ntb_arvalid(mgmt_if.arvalid),
    .ntb_mgmt_arready(mgmt_if.arready),
    .mgmt_ntb_araddr(mgmt_if.araddr),
    .mgmt_ntb_arprot(mgmt_if.arprot),
    .ntb_mgmt_rvalid(mgmt_if.rvalid),
    .mgmt_ntb_rready(mgmt_if.rready),
    .ntb_mgmt_rdata(mgmt_if.rdata),
    .ntb_mgmt_rresp(mgmt_if.rresp),
    .ntb_mgmt_irq(mgmt_if.irq)
  );

  initial begin
    sys.clk = 1'b0;
    forever begin
      #(HALF_PERIOD);
      sys.clk = ~sys.clk;
    end
  end

  // the gate-level run has no inner hierarchy to bind to
`ifndef KNTB_GATE_NETLIST
  `include "kntb_checkers_bind.svh"
  `include "kntb_coverage_bind.svh"
`endif

  kntb_env env;
  kntb_test test;

  task automatic verdict(string name);
    if (kntb_error_count == 0) begin
      $display("TEST PASSED %s at cycle %0d", name, env.cycle);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", name, kntb_error_count);
      $fatal(1, "test %s failed", name);
    end
  endtask

  initial begin
    virtual kntb_port_if port_vif[NUM_PORTS];
    string name;
    longint watchdog;

    port_vif[0] = port_if[0];
    port_vif[1] = port_if[1];
    port_vif[2] = port_if[2];
    port_vif[3] = port_if[3];

    // a falling edge before the first clock edge resets flops that start from random values
    sys.rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    sys.rst_n = 1'b0;

    if (!$value$plusargs("TEST=%s", name)) begin
      $display("TEST FAILED: no +TEST=name given");
      $fatal(1, "no test");
    end
    test = create_test(name);
    if (test == null) begin
      $display("TEST FAILED: there is no test named %s", name);
      $fatal(1, "unknown test");
    end

    env = new(sys, port_vif, mgmt_if);
    test.env = env;
    test.name = name;
    test.configure();
    watchdog = test.watchdog_cycles;
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("ERROR_LIMIT=%d", kntb_error_limit));
    $display("test %s, watchdog at %0d cycles", name, watchdog);

    // watchdog
    fork
      begin
        // the leak check may add the time a shortened quarantine takes to end
        while (env.cycle < watchdog + test.leak_cycles && !test.step_overdue()) begin
          @(negedge sys.clk);
        end
        if (test.step_overdue()) begin
          kntb_error($sformatf("watchdog: test %s still in step \"%s\" %0d cycles after it began at cycle %0d", name,
                               test.step_name, test.step_limit, test.step_start));
        end else begin
          kntb_error($sformatf("watchdog: test %s still running after %0d cycles", name, watchdog + test.leak_cycles));
        end
        env.report_stuck();
        verdict(name);
      end
    join_none

    env.start();
    env.reset_for(test.reset_cycles);
    test.body();
    env.finish(test.idle_limit);
    test.final_checks();
    test.check_leaks();
    verdict(name);
  end
endmodule

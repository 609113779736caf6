class kntb_test_random_traffic extends kntb_test;
  int unsigned requests_per_host;

  function new();
    super.new();
    track_memory = 1'b1;
    requests_per_host = 400;
    watchdog_cycles = 400000;
  endfunction

  virtual function void configure();
    kntb_port_cfg_t cfg;
    cfg = env.controller[2].cfg;
    cfg.tag10_enable = 1'b0;
    env.controller[2].cfg = cfg;
    throttle_all(80, 70, 10);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].two_start_percent = 50;
      env.controller[p].return_percent[CLS_P] = 60;
      env.host[p].set_latency(20, 400);
      env.host[p].split_percent = 50;
    end
  endfunction

  virtual task body();
    env.program_default();
    wait_credits();
    fork
      begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          fork
            automatic int source = p;
            random_requests(source, requests_per_host, 4'hF);
          join_none
        end
        wait fork;
      end
    join
    wait_hosts_idle(100000);
  endtask
endclass

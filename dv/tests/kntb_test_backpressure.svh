class kntb_test_backpressure extends kntb_test_random_traffic;
  function new();
    super.new();
    requests_per_host = 250;
  endfunction

  virtual function void configure();
    throttle_all(35, 30, 20);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.controller[p].cfg.rcb_128 = 1'b1;
      env.controller[p].gap_percent = 20;
      env.controller[p].two_start_percent = 70;
      env.controller[p].tx_hdr_capacity[CLS_P] = 4;
      env.controller[p].tx_data_capacity[CLS_P] = 64;
      env.controller[p].tx_hdr_capacity[CLS_NP] = 2;
      env.controller[p].tx_hdr_capacity[CLS_CPL] = 4;
      env.controller[p].tx_data_capacity[CLS_CPL] = 64;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.controller[p].return_percent[c] = 25;
      end
      env.host[p].set_latency(10, 600);
      env.host[p].split_percent = 70;
    end
  endfunction
endclass

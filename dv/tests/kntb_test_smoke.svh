class kntb_test_smoke extends kntb_test;
  localparam int SOURCE = 0;
  localparam int DESTINATION = 1;

  virtual task body();
    byte unsigned bar2_data[$];
    byte unsigned bar4_data[$];
    byte unsigned expected[$];
    byte unsigned fill[$];
    kntb_read bar2_read;
    kntb_read bar4_read;
    longint unsigned bar2_addr;
    longint unsigned bar4_addr;
    int segment;

    env.program_default();
    wait_credits();

    // one write and one read through bar2
    random_bytes(64, bar2_data);
    bar2_addr = kntb_env::bar2_target(SOURCE, DESTINATION) + 'h100;
    void'(env.host[SOURCE].write(BAR_2, env.bar2_offset(DESTINATION, 'h100), bar2_data));
    read(SOURCE, BAR_2, env.bar2_offset(DESTINATION, 'h100), 64, bar2_read);
    bar2_read.check_data = 1'b1;
    bar2_read.expect_data = bar2_data;

    // and through bar4, reading past the written bytes into the fill
    segment = env.bar4_segment_to(SOURCE, DESTINATION, 0);
    random_bytes(32, bar4_data);
    bar4_addr = env.bar4_target(SOURCE, segment) + 'h40;
    void'(env.host[SOURCE].write(BAR_4, env.bar4_offset(segment, 'h40), bar4_data));
    read(SOURCE, BAR_4, env.bar4_offset(segment, 'h40), 48, bar4_read);
    fill_bytes(DESTINATION, bar4_addr + 32, 16, fill);
    expected = {bar4_data, fill};
    bar4_read.check_data = 1'b1;
    bar4_read.expect_data = expected;

    wait_read(bar2_read);
    wait_read(bar4_read);
    expect_read(bar2_read, CPL_SC, "bar2 read");
    expect_read(bar4_read, CPL_SC, "bar4 read");
    expect_memory(DESTINATION, bar2_addr, bar2_data, "bar2 write");
    expect_memory(DESTINATION, bar4_addr, bar4_data, "bar4 write");
  endtask
endclass

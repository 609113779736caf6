// aperture rewrites under traffic, with values whose halves mixed would reject what both whole values admit
class kntb_test_aperture_half extends kntb_test;
  localparam int TARGET = 3;
  localparam int unsigned REWRITES = 40;
  localparam int unsigned REQUESTS = 500;

  // state a admits every bar2 window toward the target, b admits them too, and a half-written change
  // from a to b gives base 0x1_F000_0000 or limit 0x1_0FFF_FFFF, which rejects most of them
  localparam longint unsigned BASE_A = 64'h0000_0001_0000_0000;
  localparam longint unsigned LIMIT_A = 64'h0000_0001_FFFF_FFFF;
  localparam longint unsigned BASE_B = 64'h0000_0000_F000_0000;
  localparam longint unsigned LIMIT_B = 64'h0000_0002_0FFF_FFFF;

  // state c rejects the windows of sources 0 and 1, so the old and new values differ as well
  localparam longint unsigned BASE_C = 64'h0000_0001_2000_0000;
  localparam longint unsigned LIMIT_C = 64'h0000_0001_FFFF_FFFF;

  function new();
    super.new();
    watchdog_cycles = 400000;
  endfunction

  virtual function void configure();
    reads_status_free = 1'b1;
    write_percent = 50;
  endfunction

  task automatic rewrite(int state);
    case (state)
      0: env.mgmt.aperture(TARGET, BASE_A, LIMIT_A);
      1: env.mgmt.aperture(TARGET, BASE_B, LIMIT_B);
      default: env.mgmt.aperture(TARGET, BASE_C, LIMIT_C);
    endcase
  endtask

  virtual task body();
    int state;
    int next;
    logic [31:0] count;

    env.program_default();
    wait_credits();
    rewrite(0);
    state = 0;
    fork
      random_requests(0, REQUESTS, 4'b1000);
      random_requests(1, REQUESTS, 4'b1000);
      random_requests(2, REQUESTS, 4'b1000);
      begin
        for (int n = 0; n < REWRITES; n++) begin
          wait_cycles($urandom_range(200, 20));

          // mostly a to b, the change whose halves differ from both ends
          next = (state != 0) ? 0 : (kntb_controller::percent(75) ? 1 : 2);
          rewrite(next);
          state = next;
        end
        rewrite(0);
      end
    join
    wait_hosts_idle();

    // the counters must show that the rewrites changed outcomes at all
    count = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      logic [31:0] value;
      env.mgmt.error_count(s, ERR_APERTURE, value);
      count += value;
    end
    if (count == 0) begin
      kntb_error("no request was rejected by the aperture, so the test exercised nothing");
    end
    for (int word = 0; word < 4; word++) begin
      env.mgmt.read_check(AXIL_ADDR_W'(kntb_mgmt::port_block(TARGET) + 4 * word), "aperture after the rewrites");
    end
  endtask
endclass

class kntb_test_doorbell_msix extends kntb_test;
  localparam int SENDER = 0;
  localparam int RECEIVER = 1;
  localparam int unsigned MSIX_TABLE = 'h3000;
  localparam longint unsigned MSI_ADDRESS = 64'h0000_0000_FEE0_0000;
  localparam logic [31:0] MSI_DATA = 32'h0000_0041;

  function new();
    super.new();
    track_memory = 1'b1;
  endfunction

  virtual task body();
    byte unsigned data[$];
    env.program_default();
    wait_credits();

    // vector 0 of the receiver, in the table layout of the pcie base specification
    void'(env.host[RECEIVER].write_dw(BAR_0, MSIX_TABLE + 'h0, MSI_ADDRESS[31:0]));
    void'(env.host[RECEIVER].write_dw(BAR_0, MSIX_TABLE + 'h4, MSI_ADDRESS[63:32]));
    void'(env.host[RECEIVER].write_dw(BAR_0, MSIX_TABLE + 'h8, MSI_DATA));
    void'(env.host[RECEIVER].write_dw(BAR_0, MSIX_TABLE + 'hC, 32'h0));

    // the data the doorbell announces
    for (int n = 0; n < 8; n++) begin
      random_bytes(512, data);
      void'(write_tracked(SENDER, BAR_2, env.bar2_offset(RECEIVER, 512 * n), data));
    end
    wait_hosts_idle();

    kntb_error({"the doorbell registers and the msi-x vector map have no offsets in the register map, ",
                "so the doorbell cannot be rung"});
  endtask
endclass

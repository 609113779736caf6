interface kntb_sys_if;
  logic clk;
  logic rst_n;
endinterface

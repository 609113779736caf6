module kntb_regs_err
  import kntb_pkg::*;
#(
  parameter int unsigned NUM_SOURCES = 5,
  parameter int unsigned NUM_CODES = 12,
  parameter int unsigned COUNT_W = 16,
  parameter int unsigned IRQ_W = 32
) (
  input logic clk,
  input logic rst_n,

  // reports, source 0 wins the capture
  input kntb_err_event_t [NUM_PORTS-1:0][NUM_SOURCES-1:0] err_report,

  // management controls
  input logic [NUM_PORTS-1:0] engine_err_log_clear,
  input logic engine_err_count_clear_valid,
  input kntb_port_t engine_err_count_clear_port,
  input kntb_err_code_e engine_err_count_clear_code,
  input logic [IRQ_W-1:0] engine_err_irq_clear,
  input logic [IRQ_W-1:0] engine_err_irq_enable,

  // containment reported, interrupt class 7 of the port
  input logic [NUM_PORTS-1:0] contain_err_event,

  output kntb_err_event_t [NUM_PORTS-1:0] err_engine_log,
  output logic [NUM_PORTS-1:0][NUM_CODES-1:0][COUNT_W-1:0] err_engine_count,
  output logic [IRQ_W-1:0] err_engine_irq_status,
  output logic ntb_mgmt_irq
);

  localparam int unsigned IRQ_CLASSES = 8;
  localparam int unsigned INC_W = $clog2(NUM_SOURCES + 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  kntb_err_event_t [NUM_PORTS-1:0] log_q;
  kntb_err_event_t [NUM_PORTS-1:0] log_d;
  logic [NUM_PORTS-1:0] log_en;
  logic [NUM_PORTS-1:0][NUM_CODES-1:0][COUNT_W-1:0] count_q;
  logic [NUM_PORTS-1:0][NUM_CODES-1:0][COUNT_W-1:0] count_d;
  logic [NUM_PORTS-1:0][NUM_CODES-1:0] count_en;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_set;
  logic irq_q;

  function automatic logic [IRQ_CLASSES-1:0] irq_class(input kntb_err_code_e code);
    case (code)
      ERR_XLATE_MISS: return IRQ_CLASSES'(1 << 0);
      ERR_PARTITION: return IRQ_CLASSES'(1 << 1);
      ERR_APERTURE: return IRQ_CLASSES'(1 << 2);
      ERR_FIREWALL: return IRQ_CLASSES'(1 << 3);
      ERR_UNEXPECTED: return IRQ_CLASSES'(1 << 4);
      ERR_ECC_UNCORR: return IRQ_CLASSES'(1 << 5);
      ERR_TIMEOUT: return IRQ_CLASSES'(1 << 6);
      default: return '0;
    endcase
  endfunction

  // first error capture, the lowest source wins
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      log_d[port]  = log_q[port];
      log_en[port] = engine_err_log_clear[port];
      if (engine_err_log_clear[port]) begin
        log_d[port].valid = 1'b0;
      end
      if (!log_q[port].valid || engine_err_log_clear[port]) begin
        for (int source = NUM_SOURCES - 1; source >= 0; source--) begin
          if (err_report[port][source].valid) begin
            log_d[port]  = err_report[port][source];
            log_en[port] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_log
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log_q[port] <= '0;
      end else if (log_en[port]) begin
        log_q[port] <= log_d[port];
      end
    end
  end

  // counters per port and code
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int code = 0; code < NUM_CODES; code++) begin
        logic [INC_W-1:0] increment;
        logic [COUNT_W:0] sum;
        logic clear;
        increment = '0;
        for (int source = 0; source < NUM_SOURCES; source++) begin
          if (err_report[port][source].valid && 32'(err_report[port][source].code) == code + 1) begin
            increment = increment + INC_W'(1);
          end
        end
        clear = engine_err_count_clear_valid && engine_err_count_clear_port == kntb_port_t'(port)
            && 32'(engine_err_count_clear_code) == code + 1;
        sum = {1'b0, clear ? '0 : count_q[port][code]} + (COUNT_W + 1)'(increment);
        count_d[port][code] = sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
        count_en[port][code] = clear || increment != '0;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_count
    for (genvar code = 0; code < NUM_CODES; code++) begin : g_count_code
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[port][code] <= '0;
        end else if (count_en[port][code]) begin
          count_q[port][code] <= count_d[port][code];
        end
      end
    end
  end

  // interrupt status, a new event beats a clear
  always_comb begin
    irq_set = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      irq_set[port*IRQ_CLASSES+IRQ_CLASSES-1] = contain_err_event[port];
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (err_report[port][source].valid) begin
          irq_set[port*IRQ_CLASSES+:IRQ_CLASSES] |= irq_class(err_report[port][source].code);
        end
      end
    end
    irq_status_d = (irq_status_q & ~engine_err_irq_clear) | irq_set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_set | engine_err_irq_clear) != '0) begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & engine_err_irq_enable);
    end
  end

  assign err_engine_log = log_q;
  assign err_engine_count = count_q;
  assign err_engine_irq_status = irq_status_q;
  assign ntb_mgmt_irq = irq_q;

endmodule

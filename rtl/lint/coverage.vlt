`verilator_config

// testbench code is not part of the measured design
coverage_off -file "dv/*"

// macro models stand in for hard macros and are not shipped
coverage_off -file "rtl/macros/*"

// checker modules hold only assertions and are bound in for simulation, never synthesized
coverage_off -file "rtl/*_checker.sv"

// the simulator's own standard package is compiled into every build
coverage_off -file "*verilated_std.sv"

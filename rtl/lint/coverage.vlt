`verilator_config

// testbench code is not part of the measured design
coverage_off -file "dv/*"

// macro models stand in for hard macros and are not shipped
coverage_off -file "rtl/macros/*"

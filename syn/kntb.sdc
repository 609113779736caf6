# times in ps, the unit of the ASAP7 libraries
set clock_period 1739
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# the ports are timed against a virtual copy of the clock until the layout has built the unit's clock tree
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 20 [get_clocks {clk clk_io}]

# every port but the clock
set clock_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -clock clk_io -max $input_delay_max $data_inputs
set_input_delay -clock clk_io -min $input_delay_min $data_inputs
set_output_delay -clock clk_io -max $output_delay_max [all_outputs]
set_output_delay -clock clk_io -min $output_delay_min [all_outputs]

# the reset net is unbuffered until placement, so its timing is left to the layout
set_false_path -from [get_ports rst_n]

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

# boundary nets
# A unit's ports are loaded as a route to a neighbouring slice. The full design has about 452,000 um2 of cells, so
# the assembled core at 40% utilization is about 1,060 um square and a neighbouring slice lies about 530 um away.
# That wire is taken on M4, whose 0.189 fF/um is the highest of the routing layers in the platform's RC table, and
# ends at four flop D pins of 0.52 fF (DFFHQNx1 at the slow corner).
set wire_length 530
set wire_capacitance_per_um 0.189
set receivers 4
set receiver_capacitance 0.52
set receiver_load [expr {$receivers * $receiver_capacitance}]
set port_load [expr {$receiver_load + $wire_length * $wire_capacitance_per_um}]

# Hold is timed with the receiver pins alone, because the boundary nets between abutting units of one slice can be
# far shorter than a slice-to-slice route.
set_load -max $port_load [concat $data_inputs [all_outputs]]
set_load -min $receiver_load [concat $data_inputs [all_outputs]]

# A BUFx8 drives that load with a slew of about 200 ps at the slow corner, inside the library's 320 ps limit, where
# a BUFx4 would reach 370 ps.
set_driving_cell -lib_cell BUFx8_ASAP7_75t_R -pin Y $data_inputs

# the reset net is unbuffered until placement, so its timing is left to the layout
set_false_path -from [get_ports rst_n]

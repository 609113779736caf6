# the ports stand for flops of neighbouring units on one balanced clock tree, so every port delay is moved from the
# virtual port clock to the clock's arrival at the register clock pin nearest the tree's mean insertion delay, which
# follows the tree at each corner
estimate_parasitics -placement
set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins] == 0} {
  error "io_latency.tcl: no register clock pin found"
}
set total 0.0
foreach pin $clock_pins {
  set total [expr {$total + [get_property $pin arrival_max_rise]}]
}
set mean [expr {$total / [llength $clock_pins]}]
set reference ""
foreach pin $clock_pins {
  set distance [expr {abs([get_property $pin arrival_max_rise] - $mean)}]
  if {$reference eq "" || $distance < $best} {
    set reference $pin
    set best $distance
  }
}

# port delays as the constraints of the previous step hold them
unset_input_delay -clock [get_clocks clk_io] [all_inputs]
unset_output_delay -clock [get_clocks clk_io] [all_outputs]
set constraints [open $::env(RESULTS_DIR)/4_cts.sdc]
set moved 0
foreach line [split [read $constraints] "\n"] {
  if {[regexp {^set_(input|output)_delay .*-clock \[get_clocks \{clk_io\}\]} $line]} {
    eval [string map [list {-clock [get_clocks {clk_io}]} {-clock [get_clocks clk] -reference_pin $reference}] $line]
    incr moved
  }
}
close $constraints
if {$moved == 0} {
  error "io_latency.tcl: no port delay found on clk_io"
}
puts [format "%d port delays moved to %s, %.1f ps from the mean insertion delay of %.1f ps" $moved \
  [get_full_name $reference] $best $mean]

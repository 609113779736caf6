# the ports stand for flops of neighbouring units on one balanced clock tree, so the virtual port clock takes the
# mean insertion delay of this unit's own tree
estimate_parasitics -placement
set total 0.0
set count 0
foreach pin [all_registers -clock_pins] {
  set total [expr {$total + [get_property $pin arrival_max_rise]}]
  incr count
}
if {$count == 0} {
  error "io_latency.tcl: no register clock pin found"
}
set latency [expr {$total / $count}]
set_clock_latency -source $latency [get_clocks clk_io]
puts [format "port clock latency %.1f ps over %d register clock pins" $latency $count]

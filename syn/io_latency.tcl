# the ports stand for flops of neighbouring units on one balanced clock tree, so the virtual port clock takes the
# mean insertion delay of this unit's own tree. The early latency is the mean of the fastest arrivals and the late
# one that of the slowest, because a latency cannot be set per corner and this pair is never optimistic.
estimate_parasitics -placement
set early_total 0.0
set late_total 0.0
set count 0
foreach pin [all_registers -clock_pins] {
  set early_total [expr {$early_total + [get_property $pin arrival_min_rise]}]
  set late_total [expr {$late_total + [get_property $pin arrival_max_rise]}]
  incr count
}
if {$count == 0} {
  error "io_latency.tcl: no register clock pin found"
}
set early_latency [expr {$early_total / $count}]
set late_latency [expr {$late_total / $count}]
set_clock_latency -source -early $early_latency [get_clocks clk_io]
set_clock_latency -source -late $late_latency [get_clocks clk_io]
puts [format "port clock latency early %.1f late %.1f ps over %d register clock pins" $early_latency $late_latency \
  $count]

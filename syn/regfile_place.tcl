# The register files have every signal pin on their left edge, and the router left spacing faults there beside
# another macro or where an M3 track ran 0.02 to 0.03 um outside the edge. They are placed upright with a channel
# on the pin side, each pin on an M4 track under an M5 track and the nearest M3 track 0.005 um outside the edge.
set channel 15.0
set columns 4
set top_clearance 10.0
set x_step 0.144
set x_phase 0.050
set y_step 0.048

proc snap {value step phase} {
  return [format %.3f [expr {ceil(($value - $phase) / $step) * $step + $phase}]]
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_center [expr {[ord::dbu_to_microns [expr {([$core xMin] + [$core xMax]) / 2}]]}]
set core_top [ord::dbu_to_microns [$core yMax]]

set register_files {}
foreach inst [$block getInsts] {
  if {[string match fakeregfile_* [[$inst getMaster] getName]]} {
    lappend register_files [list [$inst getName] $inst]
  }
}
if {[llength $register_files] == 0} {
  return
}
set master [[lindex $register_files 0 1] getMaster]
set width [ord::dbu_to_microns [$master getWidth]]
set height [ord::dbu_to_microns [$master getHeight]]

# rows of a few macros each, centered and hung from the top
set left [expr {$core_center - $columns * ($width + $channel) / 2 + $channel}]
set index 0
foreach entry [lsort -index 0 $register_files] {
  set column [expr {$index % $columns}]
  set row [expr {$index / $columns}]
  set x [snap [expr {$left + $column * ($width + $channel)}] $x_step $x_phase]
  set y [snap [expr {$core_top - $top_clearance - ($row + 1) * $height - $row * $channel}] $y_step 0]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation R0 -exact
  incr index
}

# A register file brings every signal pin to one edge on M4, each pin beside a wide M4 supply pin of the macro.
# A via from M5 onto such a pin puts its M4 end within the end-of-line and corner spacing of that supply pin, so M5
# is kept off the pin column and every pin is reached on M4 from outside the macro.
set block [ord::get_db_block]
set m5 [[[ord::get_db] getTech] findLayer M5]
set margin [ord::microns_to_dbu 0.024]
set columns 0

foreach inst [$block getInsts] {
  if {![string match fakeregfile* [[$inst getMaster] getName]]} {
    continue
  }
  set x_min ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$x_min eq ""} {
      lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] x_min y_min x_max y_max
    }
    set x_min [expr {min($x_min, [$box xMin])}]
    set y_min [expr {min($y_min, [$box yMin])}]
    set x_max [expr {max($x_max, [$box xMax])}]
    set y_max [expr {max($y_max, [$box yMax])}]
  }
  if {$x_min eq "" || $x_max - $x_min > 2 * $margin} {
    error "pin_column.tcl: the signal pins of [$inst getName] are not on one vertical edge"
  }
  odb::dbObstruction_create $block $m5 [expr {$x_min - $margin}] $y_min [expr {$x_max + $margin}] $y_max
  incr columns
}
puts "pin_column.tcl: M5 kept off the pin column of $columns register files"

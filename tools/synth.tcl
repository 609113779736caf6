# usage: gatesyn tools/synth.tcl -top T -list F -sdc S -out DIR [-threads N] [-param P=V]..
#        [-dont_use PATTERN].. [-stages DIR] [-reference FILE] [-stop_after STAGE] -lib LIBERTY..

set top ""
set file_list ""
set sdc ""
set out_dir ""
set threads 1
set params {}
set dont_use {}
set libs {}
set stages ""
set reference ""
set stop_after ""

foreach {option value} $argv {
  switch -- $option {
    -top      { set top $value }
    -list     { set file_list $value }
    -sdc      { set sdc $value }
    -out      { set out_dir $value }
    -threads  { set threads $value }
    -param    { lappend params $value }
    -dont_use { lappend dont_use $value }
    -lib      { lappend libs $value }
    -stages   { set stages $value }
    -reference { set reference $value }
    -stop_after { set stop_after $value }
    default   { error "synth.tcl: unknown option $option" }
  }
}
foreach {name value} [list top $top list $file_list sdc $sdc out $out_dir lib $libs] {
  if {$value eq ""} { error "synth.tcl: -$name is required" }
}

# sources from the file list, one path a line
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim [regsub {//.*$|#.*$} $line ""]]
  if {$line ne ""} { lappend sources $line }
}
close $list_file

# the first library sets the time unit, so the caller passes the macros last
read_liberty $libs
set_dont_use $dont_use
set_thread_count $threads

set rtl_options [list -top $top]
foreach param $params { lappend rtl_options -parameter $param }
read_rtl {*}$rtl_options {*}$sources
set_design_rules -no_loops -same_polarity

# the elaboration check reads the design as far as the flat stage only
if {$stop_after ne ""} {
  synthesize -stop_after $stop_after
  exit 0
}

read_sdc $sdc

# the stages guide the equivalence checker and leave the netlist as it is
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

puts "#### section cells"
report_cell_usage -flat
puts "#### section memories"
report_memories
puts "#### section results"
report_results
puts "#### section worst"
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "#### section estimate"
report_estimate -path_count 4
puts "#### section paths"
report_checks -path_count 10 -digits 1
puts "#### section endpoints"
report_checks -path_count 200 -format end -digits 1
puts "#### section registers"
report_checks -path_count 10 -to [all_registers -data_pins] -digits 1
puts "#### section end"

write_netlist -flat $out_dir/$top.v
if {$reference ne ""} {
  write_reference -findings $reference.findings $reference
}

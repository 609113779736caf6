source [file join [file dirname [info script]] io_latency.tcl]
source [file join [file dirname [info script]] pin_column.tcl]

# Every port enters or leaves a flop, so a small unit needs hold buffers on most of its paths, more than the one
# buffer in five cells that the repair after global routing may add. They are added here without that limit, and
# the repair after global routing takes the rest.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100

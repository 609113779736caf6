# the reset tree is buffered by now, so its recovery and removal checks are timed from here on
unset_path_exceptions -from [get_ports rst_n]

# Resets are buffered from here on, so their paths are timed like data.
unset_path_exceptions -from [get_ports -quiet {*rst_n *presetn}]

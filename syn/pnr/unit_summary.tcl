# Figures of the routed unit, read by the layout report script
set summary_dir $::env(REPORTS_DIR)
set block [ord::get_db_block]

# TIMING PER CORNER
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 1 -format full \
    > $summary_dir/6_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 1 -format full \
    > $summary_dir/6_hold_$corner.rpt
}

# CELLS AND AREA
set physical_only [find_physical_only_masters]
set cells 0
foreach inst [$block getInsts] {
  if {[lsearch -exact $physical_only [[$inst getMaster] getName]] < 0} {
    incr cells
  }
}
report_design_area > $summary_dir/6_area.rpt

# ROUTED NETS
# A signal net with two or more pins and no wire is counted as unrouted.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set out [open $summary_dir/6_unit_summary.rpt w]
puts $out "cells $cells"
puts $out "nets $nets"
puts $out "unrouted $unrouted"
close $out

# PORT DELAYS
# The constraints as timed and the list of ports, so that the report can check
# a minimum and a maximum delay on every port.
write_sdc -no_timestamp $summary_dir/6_port_delays.sdc
set out [open $summary_dir/6_ports.rpt w]
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  puts $out "[string tolower [$bterm getIoType]] [$bterm getName]"
}
close $out

# Sign-off figures of the finished layout, one line each

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack per corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" \
    $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# Routed nets
# A signal net with two or more pins and no wire was never routed.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts $report "unrouted [$net getName]"
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"

# Size
# Fill and tap cells are left out of the cell count.
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] ni {CORE_SPACER CORE_WELLTAP}} {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "design_area_um2 [sta::format_area [rsz::design_area] 1]"
close $report

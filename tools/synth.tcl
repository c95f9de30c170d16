# Synthesis of one top against the slow-corner libraries, with timing and area reports

proc usage {} {
  puts stderr "usage: gatesyn tools/synth.tcl -top T -out DIR -sdc FILE -f LIST.. \[-define N=V..\]\
    \[-source FILE..\] -lib FILE.. \[-lef FILE..\] \[-blackbox M..\] \[-keep M..\] \[-dont_use P..\] \[-tie CELL\]\
    \[-threads N\] \[-paths N\]"
  exit 2
}

# Options
set top ""
set out ""
set sdc ""
set lists {}
set sources {}
set defines {}
set libs {}
set lefs {}
set boxes {}
set kept {}
set dont_use {}
set tie ""
set threads 1
set path_count 20
set words $argv
while {[llength $words] > 0} {
  set words [lassign $words option value]
  switch -- $option {
    -top { set top $value }
    -out { set out $value }
    -sdc { set sdc $value }
    -f { lappend lists $value }
    -source { lappend sources $value }
    -define { lappend defines $value }
    -lib { lappend libs $value }
    -lef { lappend lefs $value }
    -blackbox { lappend boxes $value }
    -keep { lappend kept $value }
    -dont_use { lappend dont_use $value }
    -tie { set tie $value }
    -threads { set threads $value }
    -paths { set path_count $value }
    default { usage }
  }
}
if {$top eq "" || $out eq "" || $sdc eq "" || [llength $libs] == 0} {
  usage
}

# File lists, nested, with +define+ lines
proc read_list {path} {
  global sources defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words [regsub -all {(//|#)[^\n]*} $text ""]
  while {[llength $words] > 0} {
    set words [lassign $words word]
    if {$word eq "-f"} {
      set words [lassign $words nested]
      read_list $nested
    } elseif {[string match "+define+*" $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } else {
      lappend sources $word
    }
  }
}

set given_sources $sources
set sources {}
foreach list $lists {
  read_list $list
}
set sources [concat $sources $given_sources]

# Libraries and design
file mkdir $out
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
foreach lef $lefs {
  read_lef $lef
}
if {$tie ne ""} {
  set_tie_cells -high [list TIEHIx1_$tie H] -low [list TIELOx1_$tie L]
}
set_design_rules -same_polarity
if {[llength $kept] > 0} {
  set_keep_hierarchy -ports $kept
}

set options [list -top $top]
foreach define $defines {
  lappend options -define $define
}
foreach box $boxes {
  lappend options -blackbox $box
}
read_rtl {*}$options {*}$sources

read_sdc $sdc
synthesize

# Reports
report_results > $out/results.txt
report_memories > $out/memories.txt
report_cell_usage -flat > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count $path_count > $out/paths.txt
report_checks -path_count 100000 -format end -slack_max 0 > $out/failing.txt
write_netlist $out/netlist.v

set endpoints [concat [all_registers -data_pins] [all_outputs]]
set failing 0
foreach pin $endpoints {
  if {[get_property $pin slack_max] < 0} {
    incr failing
  }
}

set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "cells [llength [get_cells *]]"
puts $summary "macros [llength [get_cells -filter {is_macro == true} *]]"
puts $summary "registers [llength [all_registers -cells]]"
puts $summary "setup_slack_before_repair_ps [format %.1f [worst_slack -max]]"
puts $summary "tns_before_repair_ps [format %.1f [total_negative_slack -max]]"
puts $summary "failing_endpoints_before_repair $failing"
puts $summary "endpoints [llength $endpoints]"
close $summary

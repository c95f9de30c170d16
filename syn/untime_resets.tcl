# Reset ports left out of timing until they are buffered

set reset_ports [get_ports -quiet {rst_n preset_n}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

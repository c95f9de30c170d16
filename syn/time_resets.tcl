# Reset ports timed again, before the stage writes its constraints

set reset_ports [get_ports -quiet {rst_n preset_n}]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}

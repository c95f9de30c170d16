# Core clock constraints, for scv_top and for each unit built alone

# The ASAP7 libraries count time in picoseconds and capacitance in femtofarads.
set clock_period 2083
set port_share 0.2

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# Port clock
# The register behind each port hangs on the same clock tree as ours, so port delays count from
# the clock's arrival at one of our registers rather than from the clock port. Counted from the
# port, an input launched in the neighbouring unit seemed to arrive about 210 ps (the tree's
# latency at the slow corner) ahead of the capturing clock, and hold repair padded every input path
# by that much. The reference register follows the tree at each corner, and before the tree is
# built it sees the ideal clock, so nothing changes there. Synthesis times the ports from the clock
# itself and warns that it reads the reference pin so.
set port_clock [list -clock clk]
set register_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend register_clocks [get_full_name $pin]
}
if {[llength $register_clocks] > 0} {
  lappend port_clock -reference_pin [get_pins [lindex [lsort $register_clocks] 0]]
}

# Port budget
# The logic and wires on the far side of a port get a fifth of the period. The earliest arrival is
# a fast-corner clock-to-Q, and the far register needs 20 ps of hold.
set_input_delay -max [expr {$port_share * $clock_period}] {*}$port_clock $data_inputs
set_input_delay -min 30 {*}$port_clock $data_inputs
set_output_delay -max [expr {$port_share * $clock_period}] {*}$port_clock [all_outputs]
set_output_delay -min -20 {*}$port_clock [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

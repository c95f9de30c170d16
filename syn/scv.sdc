# Core clock constraints, for scv_top and for each unit built alone

# The ASAP7 libraries count time in picoseconds and capacitance in femtofarads.
set clock_period 2083
set port_share 0.2

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# Port clock
# Port delays count from the clock's arrival at one of our flip-flops, because the register on the
# far side of a port sits on the same clock tree. Counted from the clock port, an input seemed to
# arrive a whole tree latency (about 210 ps at the slow corner) before the capturing edge, and hold
# repair padded every input path by that much. Before the tree is built the reference pin sees the
# ideal clock. RAM macros are passed over because their clock pins are balanced differently.
set port_clock [list -clock clk]
set flop_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[string match */CLK $name]} {
    lappend flop_clocks $name
  }
}
if {[llength $flop_clocks] > 0} {
  lappend port_clock -reference_pin [get_pins [lindex [lsort $flop_clocks] 0]]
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

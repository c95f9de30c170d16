# Core clock constraints, for scv_top and for each unit built alone

# The ASAP7 libraries count time in picoseconds and capacitance in femtofarads.
set clock_period 2083
set port_share 0.2

create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
# Our clock is the ADC sample clock (61.44 GS/s) divided by 128. Setup carries 20 ps of peak period
# jitter from the divider and the chip's clock distribution, 20 ps of on-chip variation on the tree
# branches that launch and capture do not share (5% each way on about 200 ps of latency), and 20 ps
# for extraction after routing and local variation of the data path. Hold sees launch and capture on
# one edge, so jitter drops out, and it keeps the variation and 5 ps for extraction. Before the tree
# is built the variation share stands in for its skew.
set clock_jitter 20
set clock_variation 20
set setup_margin 20
set hold_margin 5
set_clock_uncertainty -setup [expr {$clock_jitter + $clock_variation + $setup_margin}] [get_clocks clk]
set_clock_uncertainty -hold [expr {$clock_variation + $hold_margin}] [get_clocks clk]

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

# Core clock constraints, for scv_top and for each unit built alone

# The ASAP7 libraries count time in picoseconds and capacitance in femtofarads.
set clock_period 2083
set port_share 0.2

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# Port budget
# The logic and wires on the far side of a port get a fifth of the period. The earliest arrival is
# a fast-corner clock-to-Q, and the far register needs 20 ps of hold.
set_input_delay -max [expr {$port_share * $clock_period}] -clock clk $data_inputs
set_input_delay -min 30 -clock clk $data_inputs
set_output_delay -max [expr {$port_share * $clock_period}] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Check that every output port of a synthesized unit comes straight from a register

# Run by OpenSTA's sta: NETLIST, TOP and LIBS (a list) come from the environment, and SDC is optional.
foreach name {NETLIST TOP LIBS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "check_outputs: $name is not set"
    exit 2
  }
}

# The platform's Liberty files draw warnings on arcs from output pins, which we do not use.
suppress_msg 1212
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
if {[info exists ::env(SDC)] && $::env(SDC) ne ""} {
  read_sdc $::env(SDC)
}

proc is_register {instance} {
  foreach pin [get_pins -of_objects $instance] {
    if {[get_property $pin is_register_clock]} {
      return 1
    }
  }
  return 0
}

proc is_tie {instance} {
  return [string match TIE* [get_property $instance ref_name]]
}

# The driver of a net: a cell's output pin, an input port of the top, or nothing
proc net_driver {net} {
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] eq "output"} {
      return [list pin $pin]
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] eq "input"} {
      return [list port [get_full_name $port]]
    }
  }
  return {}
}

# Walk back from the port through buffers and inverters to a register or macro, a tie cell, or
# anything else, which fails
proc trace_port {name} {
  set net [get_nets $name]
  set passed {}
  while {1} {
    lassign [net_driver $net] kind driver
    if {$kind eq ""} {
      return [list fail "no driver" $passed]
    }
    if {$kind eq "port"} {
      return [list fail "input port $driver" $passed]
    }
    set instance [get_cells -of_objects $driver]
    set cell [get_property $instance ref_name]
    if {[is_tie $instance]} {
      return [list constant $cell $passed]
    }
    if {[is_register $instance]} {
      set verdict [expr {[llength $passed] <= 1 ? "register" : "buffered"}]
      return [list $verdict "[get_full_name $instance] ($cell)" $passed]
    }
    if {![get_property $instance is_buffer] && ![get_property $instance is_inverter]} {
      return [list fail "logic [get_full_name $instance] ($cell)" $passed]
    }
    lappend passed $cell
    foreach pin [get_pins -of_objects $instance] {
      if {[get_property $pin direction] eq "input"} {
        set net [get_nets -of_objects $pin]
      }
    }
  }
}

# A register through two or more buffers and inverters holds no logic but is listed, because
# the rule allows one.
set counts [dict create register 0 buffered 0 constant 0 fail 0]
set ports {}
foreach port [all_outputs] {
  lappend ports [get_full_name $port]
}
set ports [lsort $ports]
foreach name $ports {
  lassign [trace_port $name] verdict source passed
  dict incr counts $verdict
  if {$verdict in {fail buffered}} {
    puts "[string toupper $verdict] $name from $source through [llength $passed] cells\
      ([join $passed {, }])"
  }
}

# Worst port paths against the SDC's output budget, ideal clock and no wires
if {[info exists ::env(SDC)] && $::env(SDC) ne ""} {
  report_checks -to [all_outputs] -group_path_count 5 -format end -digits 1
}

puts "output ports [llength $ports]: from a register [dict get $counts register],\
  through more buffers [dict get $counts buffered], constant [dict get $counts constant],\
  failing [dict get $counts fail]"
exit [expr {[dict get $counts fail] > 0 ? 1 : 0}]

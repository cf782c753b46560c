# Port and reset timing from clock tree synthesis on

# Slice constraints, port budgets and the 50 ps uncertainty
source [file join [file dirname [file normalize [info script]]] hs_llc.sdc]

# The macros' clock pins take 40 ps more hold uncertainty for the hold
# repairs after the clock tree and after global routing, and
# hs_post_grt.tcl takes it off again before routing, so the final check
# times hold with the clock's own 50 ps. From global to detailed routing the
# wires into the data banks' macros lost up to 48 ps of hold slack, more
# than the repair margin keeps on other endpoints.
set macro_clock_pins [get_pins -hierarchical {*u_macro/clk *u_macro/wclk}]
set_clock_uncertainty -hold [expr {$clock_uncertainty + 40}] $macro_clock_pins

# Each port's delays count from the clock's arrival at one register beside
# it, the first that the port feeds or that drives it. This assumes that the
# neighbour's register is clocked at the same instant as ours, so from here
# on a port loses no insertion delay on hold and gains none on setup, at
# every corner. Before the tree that arrival is the ideal edge, and the
# timing is unchanged.
proc reference_clock_pin {pins} {
  foreach pin $pins {
    set name [get_full_name $pin]
    set cut [string last / $name]
    if {$cut < 0} {
      continue
    }
    set clock [get_pins -quiet [string range $name 0 $cut]CLK]
    if {[llength $clock] == 1} {
      return $clock
    }
  }
  return ""
}

# Most ports are one buffer from their register, so short walks come first
proc port_reference {port direction} {
  foreach levels {3 12 0} {
    if {$direction eq "in"} {
      set pins [get_fanout -from $port -endpoints_only -levels $levels]
    } else {
      set pins [get_fanin -to $port -startpoints_only -levels $levels]
    }
    set reference [reference_clock_pin $pins]
    if {$reference ne ""} {
      return $reference
    }
  }
  return ""
}

# Find every reference before setting any delay, since each new delay
# sends the next walk through a fresh timing update
set references {}
foreach port [concat $data_inputs [get_ports rst_ni]] {
  lappend references $port in [port_reference $port in]
}
foreach port [all_outputs] {
  lappend references $port out [port_reference $port out]
}

set unreferenced 0
foreach {port direction reference} $references {
  if {$reference eq ""} {
    incr unreferenced
  } elseif {$direction eq "in"} {
    set_input_delay -max $input_max -clock clk -reference_pin $reference $port
    set_input_delay -min $input_min -clock clk -reference_pin $reference $port
  } else {
    set_output_delay -max $output_max -clock clk -reference_pin $reference $port
    set_output_delay -min $output_min -clock clk -reference_pin $reference $port
  }
}
puts "ports timed from the ideal clock edge, with no register beside them: $unreferenced"

# The SDC leaves the reset input out of timing because its net is one
# unbuffered wire to every register until placement has repaired it. From
# here on the buffered tree is timed like any other input.
unset_path_exceptions -from [get_ports rst_ni]

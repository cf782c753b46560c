# Slice constraints: one clock at 384 MHz (ASAP7 time unit is the picosecond)

set clock_period 2604
set clock_uncertainty 50

# Ports of the slice get 40% of the period on each side. A unit synthesized
# alone sees its ports as inner nets of the slice, driven by or feeding a
# neighbour's registers, so its runs set HS_PORT_SHARE to a smaller share.
set port_share 0.40
if {[info exists ::env(HS_PORT_SHARE)] && $::env(HS_PORT_SHARE) ne ""} {
  set port_share $::env(HS_PORT_SHARE)
}

set input_max  [expr {$port_share * $clock_period}]
set input_min  50
set output_max [expr {$port_share * $clock_period}]
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

# These count from the ideal clock edge. From clock tree synthesis on,
# hs_pre_cts.tcl counts them from the clock's arrival at a register beside
# each port, so that the ports keep the same budgets behind the tree.
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset is asynchronous on assertion and is timed from a synchronizer
# outside the slice on release.
set_input_delay -max $input_max -clock clk [get_ports rst_ni]
set_input_delay -min $input_min -clock clk [get_ports rst_ni]

# Until placement the reset is one unbuffered net to every register, so its
# recovery and removal checks are left out of synthesis, floorplan and
# placement. The layout flow takes this exception back before clock tree
# synthesis (hs_pre_cts.tcl), and the routed design times the reset.
set_false_path -from [get_ports rst_ni]

set_load 2.0 [all_outputs]

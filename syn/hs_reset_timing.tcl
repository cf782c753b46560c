# Reset recovery and removal timing from clock tree synthesis on
#
# The SDC leaves the reset input out of timing because its net is one
# unbuffered wire to every register until placement has repaired it. From
# here on the buffered tree is timed like any other input.

unset_path_exceptions -from [get_ports rst_ni]

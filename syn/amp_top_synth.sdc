source [file join [file dirname [info script]] amp_top.sdc]

# Synthesis builds for 150 ps less than the period, which it would otherwise
# trade for area, so the layout has room for its wires and clock tree.
set_clock_uncertainty -setup 150 [get_clocks clk]

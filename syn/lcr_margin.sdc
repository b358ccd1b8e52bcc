# Synthesis aim: the constraints of lcr.sdc with 1.0 ns of the period held back as clock
# uncertainty, so that a clock met here leaves every path at least 1.0 ns of setup slack
# against lcr.sdc. Synthesis trades any slack it is not asked for against area, so only
# an aim inside the period shows the margin.
source syn/lcr.sdc
set_clock_uncertainty [expr {0.25 + 1.0}] [get_clocks clk]

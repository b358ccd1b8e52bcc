# Synthesis aim for looper-FE: lfe.sdc with 1.0 ns of the period held back as clock
# uncertainty, as lcr_margin.sdc does for looper-CR.
source syn/lfe.sdc
set_clock_uncertainty [expr {0.25 + 1.0}] [get_clocks clk]

# looper-FE timing constraints, 96 MHz
set clk_period 10.42
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# ports: 30 % of the period outside the block at most, 0.2 ns at least
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 0.2 -clock clk $data_inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 0.2 -clock clk [all_outputs]

# The reset enters through the synchronizer, so its arrival is not timed.
set_false_path -from [get_ports rst_n]

set_load 0.01 [all_outputs]

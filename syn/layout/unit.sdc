# looper-CR unit layout constraints, 96 MHz, clock as in syn/lcr.sdc
set clk_period 10.42
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Port budgets.
# Ports of the block keep the 30 % of syn/lcr.sdc. Every other port connects to another
# unit, and those signals are registers, so the net gets 2.0 ns from the clock edge to the
# reader's pin: 1.5 ns from the clock pin to the driver's port and 0.5 ns of wire between
# the units. The handoff acknowledge of lcr_pll is combinational, so its net is given up
# to 5.0 ns inside lcr_pll and arrives at lcr_fll at 5.5 ns. On the early side the hold
# check of a net between units is made once, at the reader, which takes the neighbour's
# register to change 0.1 ns after the clock edge at the soonest. Outputs only have to
# change after the edge.
set unit_in_max 2.0
set unit_out_max [expr {$clk_period - 1.5}]
set ack_out_max [expr {$clk_period - 5.0}]
set ack_in_max 5.5
set unit_in_min 0.1
set unit_out_min 0.0
set block_max [expr {0.3 * $clk_period}]
set block_min 0.2

proc ports_except {ports skip} {
  foreach port $skip {
    set ports [lsearch -all -inline -not -exact $ports $port]
  }
  return $ports
}

set block_patterns {s_axis_* m_axis_* psel* penable* pwrite* paddr* pwdata* pstrb* pprot*
  prdata* pready* pslverr* irq*}
set block_ports {}
foreach pattern $block_patterns {
  foreach port [get_ports -quiet $pattern] {
    lappend block_ports $port
  }
}
set ack_ports [get_ports -quiet pll_handoff_ack*]

set block_inputs [ports_except [all_inputs] [ports_except [all_inputs] $block_ports]]
set block_outputs [ports_except [all_outputs] [ports_except [all_outputs] $block_ports]]
set unit_inputs [ports_except [all_inputs] [concat $block_ports $ack_ports [get_ports clk]]]
set unit_outputs [ports_except [all_outputs] [concat $block_ports $ack_ports]]
set ack_inputs [ports_except [all_inputs] [ports_except [all_inputs] $ack_ports]]
set ack_outputs [ports_except [all_outputs] [ports_except [all_outputs] $ack_ports]]

# block ports
if {[llength $block_inputs]} {
  set_input_delay -max $block_max -clock clk $block_inputs
  set_input_delay -min $block_min -clock clk $block_inputs
}
if {[llength $block_outputs]} {
  set_output_delay -max $block_max -clock clk $block_outputs
  set_output_delay -min $block_min -clock clk $block_outputs
}

# registered ports between units, the synchronized reset among them
if {[llength $unit_inputs]} {
  set_input_delay -max $unit_in_max -clock clk $unit_inputs
  set_input_delay -min $unit_in_min -clock clk $unit_inputs
}
if {[llength $unit_outputs]} {
  set_output_delay -max $unit_out_max -clock clk $unit_outputs
  set_output_delay -min $unit_out_min -clock clk $unit_outputs
}

# combinational handoff acknowledge
if {[llength $ack_inputs]} {
  set_input_delay -max $ack_in_max -clock clk $ack_inputs
  set_input_delay -min $unit_in_min -clock clk $ack_inputs
}
if {[llength $ack_outputs]} {
  set_output_delay -max $ack_out_max -clock clk $ack_outputs
  set_output_delay -min $unit_out_min -clock clk $ack_outputs
}

set_load 0.01 [all_outputs]

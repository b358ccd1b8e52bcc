# looper-CR unit layout constraints
# Clock, uncertainty, block port budgets and output load as in lcr.sdc. The flow reads a
# copy of this file, so lcr.sdc is found through LAYOUT_SDC_DIR.
source [file join $::env(LAYOUT_SDC_DIR) lcr.sdc]

# The rst_n of a unit is the synchronized reset, not the block pin that lcr.sdc cuts, so
# its recovery and removal are timed again. lcr.sdc warns that units have no pps port.
unset_path_exceptions -from [get_ports rst_n]

# Port budgets.
# Every port that is not a block port connects to another unit or part, and most of those
# signals are registers, so the net gets 2.0 ns from the clock edge to the reader's pin:
# 1.5 ns from the edge to the driver's port (its clock tree, clock to Q and an output
# buffer) and 0.5 ns of wire. The combinational nets below are given a time from the edge
# at the driver's port instead, and reach the reader 0.5 ns later. These budgets start at
# the ideal edge and so already hold the driver's clock latency, while the timer credits
# the reader's own latency at capture.
#
# The driver of an input hangs on the same clock tree as the reader, but once the tree is
# built the timer adds no clock latency to a port delay. The minimum delay therefore
# holds that latency, taken as the earliest register clock pin of any unit at the fast
# corner and rounded down, plus the fastest clock to Q. Without it every input was
# padded for a skew that one tree cannot have. The 0.25 ns uncertainty still covers the
# skew it can have. Outputs only have to change after the edge, because the hold check of
# a net between units is made once, at the reader.
set unit_clock_latency_min 0.14
set unit_clock_to_q_min 0.1
set unit_wire 0.5
set unit_in_max 2.0
set unit_out_max [expr {$clk_period - ($unit_in_max - $unit_wire)}]
set unit_in_min [expr {$unit_clock_latency_min + $unit_clock_to_q_min}]
set unit_out_min 0.0

# Combinational nets: the handoff acknowledge of lcr_pll to lcr_fll, and the lane sum of
# the sensitivity from lcr_pll_error into lcr_pll_comp of lcr_pll_filter. The lane adder
# needs about 3.3 ns from the edge at the slow corner, and the compensation the rest.
set handoff_budgets {
  pll_handoff_ack* 5.0
  pll_sens_total* 3.8
}

proc ports_except {ports skip} {
  foreach port $skip {
    set ports [lsearch -all -inline -not -exact $ports $port]
  }
  return $ports
}

proc ports_among {ports keep} {
  return [ports_except $ports [ports_except $ports $keep]]
}

set block_patterns {s_axis_* m_axis_* psel* penable* pwrite* paddr* pwdata* pstrb* pprot*
  prdata* pready* pslverr* irq*}
set block_ports {}
foreach pattern $block_patterns {
  foreach port [get_ports -quiet $pattern] {
    lappend block_ports $port
  }
}

# combinational nets between units or parts
set handoff_ports {}
foreach {pattern budget} $handoff_budgets {
  set ports [get_ports -quiet $pattern]
  set inputs [ports_among [all_inputs] $ports]
  set outputs [ports_among [all_outputs] $ports]
  if {[llength $inputs]} {
    set_input_delay -max [expr {$budget + $unit_wire}] -clock clk $inputs
    set_input_delay -min $unit_in_min -clock clk $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -max [expr {$clk_period - $budget}] -clock clk $outputs
    set_output_delay -min $unit_out_min -clock clk $outputs
  }
  set handoff_ports [concat $handoff_ports $ports]
}

# registered ports between units, the synchronized reset among them
set unit_inputs [ports_except [all_inputs] [concat $block_ports $handoff_ports [get_ports clk]]]
set unit_outputs [ports_except [all_outputs] [concat $block_ports $handoff_ports]]
if {[llength $unit_inputs]} {
  set_input_delay -max $unit_in_max -clock clk $unit_inputs
  set_input_delay -min $unit_in_min -clock clk $unit_inputs
}
if {[llength $unit_outputs]} {
  set_output_delay -max $unit_out_max -clock clk $unit_outputs
  set_output_delay -min $unit_out_min -clock clk $unit_outputs
}

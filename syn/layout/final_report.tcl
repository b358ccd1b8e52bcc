# Unit figures for the layout summary, written after the flow's final report.
set block [ord::get_db_block]
set path $::env(REPORTS_DIR)/6_unit_figures.rpt

# cells without fillers, taps and decaps
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match "*decap*" [$master getName]]} {
    continue
  }
  if {[$master getType] in {CORE_WELLTAP CORE_SPACER CORE_ANTENNACELL}} {
    continue
  }
  incr cells
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set out [open $path w]
puts $out "cells $cells"
puts $out "unrouted $unrouted"
close $out

report_design_area >> $path

# earliest register clock at the fast corner, the launch that unit.sdc assumes
with_output_to_variable latency_text { report_clock_latency -corner fast -digits 3 }
set latencies {}
foreach {line latency} [regexp -all -inline -line {^\s*(-?[\d.]+)\s+-?[\d.]+\s+latency$} $latency_text] {
  lappend latencies $latency
}

# worst slack per corner
set out [open $path a]
if {[llength $latencies]} {
  puts $out "latency fast [tcl::mathfunc::min {*}$latencies]"
}
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $out "$check $corner none"
    } else {
      puts $out "$check $corner [sta::format_time [[lindex $ends 0] slack] 3]"
    }
  }
}
close $out

# Synthesis and timing at the slow corner.
# argv: top filelist sdc netlist report_dir [LANES]
lassign $argv top filelist sdc netlist report_dir lanes
if {![info exists ::env(PDK_ROOT)]} { error "PDK_ROOT is not set" }
set pdk_root $::env(PDK_ROOT)
set stdcell $pdk_root/ihp-sg13g2/libs.ref/sg13g2_stdcell

read_liberty $stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_lef -tech $stdcell/lef/sg13g2_tech.lef
if {[info exists ::env(SYNTH_THREADS)]} { set_thread_count $::env(SYNTH_THREADS) }

set files {}
set fh [open $filelist]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line] || [string match "+incdir+*" $line]} {
    continue
  }
  lappend files $line
}
close $fh

if {$lanes ne ""} {
  read_rtl -top $top -include rtl/include -parameter LANES=$lanes {*}$files
} else {
  read_rtl -top $top -include rtl/include {*}$files
}
read_sdc -read_dir [file dirname $sdc] $sdc

# The rotated samples feed the detector, the decisions and the FLL in every lane, so the
# registers that fan out widely are copied and their readers shared out.
set_register_copies -max_fanout 6
synthesize -goal balanced -check

file mkdir $report_dir
report_results > $report_dir/results.txt
report_estimate -path_count 4 > $report_dir/estimate.txt
report_cell_usage > $report_dir/cells.txt
report_design_area > $report_dir/area.txt
report_worst_slack -max -digits 3 > $report_dir/wns_max.txt
report_checks -path_count 10 -group_path_count 10 -format end -digits 3 > $report_dir/paths_end.txt
report_checks -path_count 3 -digits 3 > $report_dir/paths_full.txt

# Registers of a path class by cell name. A kept module is entered by a slash and a
# flattened one by a dot, so each | of a name is tried both ways; an empty class stops
# the run.
proc separator_forms {name} {
  set at [string first | $name]
  if {$at < 0} { return [list $name] }
  set forms {}
  foreach sep {/ .} {
    lappend forms {*}[separator_forms [string replace $name $at $at $sep]]
  }
  return $forms
}

proc class_cells {what names} {
  set found {}
  foreach name $names {
    foreach pattern [separator_forms $name] {
      set found [concat $found [get_cells -quiet $pattern]]
    }
  }
  if {[llength $found] == 0} { error "no registers found for $what ($names)" }
  return [lsort -unique $found]
}

# Path classes of looper-CR, the carrier-loop recurrence and the detector path, timed
# before repair with ideal clocks. looper-FE has no classes, so its report holds every path.
if {$top eq "lcr_top"} {
  # The loop filter keeps the newest step beside delta as radix-4 digits, and those feed
  # the next step in its place, so they start the recurrence too.
  set loop_delta [class_cells "the loop's delta register and its digits" \
    {u_pll|u_filter|u_loop|pll_delta* u_pll|u_filter|u_loop|pll_dq_one*
     u_pll|u_filter|u_loop|pll_dq_two* u_pll|u_filter|u_loop|pll_dq_flip*}]
  set loop_ends [class_cells "the loop's delta, dv and nu registers" \
    {u_pll|u_filter|u_loop|pll_delta* u_pll|u_filter|u_loop|pll_dv* u_pll|u_filter|u_loop|pll_nu*}]
  set rot_out [class_cells "the rotator output registers" {u_nco_rot|g_lane*rotator|rot_data_s5*}]
  set det_eps [class_cells "the detector error registers" {u_pll|u_error|g_lane*u_det|pll_eps_s6*}]

  report_checks -from $loop_delta -to $loop_ends -format end -digits 3 > $report_dir/ideal_loop.txt
  report_checks -from $rot_out -to $det_eps -format end -digits 3 > $report_dir/ideal_detector.txt
  set_false_path -from $loop_delta -to $loop_ends
  set_false_path -from $rot_out -to $det_eps
}
report_checks -format end -digits 3 > $report_dir/ideal_other.txt

write_netlist -flat -noattr $netlist

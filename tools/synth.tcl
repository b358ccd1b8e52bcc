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
read_sdc $sdc

# The rotated samples feed the detector, the decisions and the FLL in every lane, so the
# registers that fan out widely are copied and their readers shared out.
set_register_copies -max_fanout 6
synthesize -goal balanced -check

file mkdir $report_dir
report_results > $report_dir/results.txt
report_worst_slack -max -digits 3 > $report_dir/wns_max.txt
report_worst_slack -min -digits 3 > $report_dir/wns_min.txt
report_checks -path_count 10 -group_path_count 10 -format end -digits 3 > $report_dir/paths_end.txt
report_checks -path_count 3 -digits 3 > $report_dir/paths_full.txt
report_design_area > $report_dir/area.txt
write_verilog -noattr $netlist

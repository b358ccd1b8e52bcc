# Synthesis of one unit for layout and the equivalence check, slow corner.
# argv: top parameters (LANES value, NAME=VALUE list or -) sdc netlist stages_dir report_dir
#       [modules read as boxes]
lassign $argv top lanes sdc netlist stages_dir report_dir kept
if {![info exists ::env(PDK_ROOT)]} { error "PDK_ROOT is not set" }
set stdcell $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

read_liberty -dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} \
  $stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_lef -tech $stdcell/lef/sg13g2_tech.lef
if {[info exists ::env(SYNTH_THREADS)]} { set_thread_count $::env(SYNTH_THREADS) }

set files {}
set fh [open rtl/lcr.f]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line] || [string match "+incdir+*" $line]} {
    continue
  }
  lappend files $line
}
close $fh

# Every register of the RTL stays, uncopied and of the same polarity where the kit
# allows, so that the equivalence check pairs registers one to one.
set_design_rules -same_polarity
set_keep_registers

# Modules kept apart are synthesized on their own runs, each with the stages of its own
# proof, and are boxes here. Stages of a flat run guide no proof of a part.
set options {}
foreach module $kept {
  if {$module ne $top} { lappend options -blackbox $module }
}
if {$lanes ne "-"} {
  foreach parameter [split $lanes ,] {
    if {[string first = $parameter] < 0} { set parameter LANES=$parameter }
    lappend options -parameter $parameter
  }
}
read_rtl -top $top -include rtl/include {*}$options {*}$files
read_sdc $sdc
set_register_copies -off

synthesize -goal balanced -check -stages $stages_dir

file mkdir $report_dir
report_results > $report_dir/results.txt
report_estimate -path_count 4 > $report_dir/estimate.txt
report_checks -path_count 20 -group_path_count 20 -format end -digits 3 > $report_dir/paths_end.txt
write_verilog -noattr $netlist

# Synthesis of one unit as pnr_unit.sh builds it, with the timing reports behind its estimate.
# gatesyn unit_paths.tcl TOP OUT_DIR SDC FILE_LIST THREADS SEED LIBERTY.. [-- FROM TO ..]

lassign $argv top out_dir sdc file_list threads seed
set rest [lrange $argv 6 end]
set split [lsearch -exact $rest --]
if {$split < 0} {
  set libs $rest
  set pairs {}
} else {
  set libs [lrange $rest 0 [expr {$split - 1}]]
  set pairs [lrange $rest [expr {$split + 1}] end]
}
if {$seed eq "" || [llength $libs] == 0 || [llength $pairs] % 2 != 0} {
  error "usage: unit_paths.tcl TOP OUT_DIR SDC FILE_LIST THREADS SEED LIBERTY.. \[-- FROM TO ..\]"
}
file mkdir $out_dir

# SOURCES
source [file join [file dirname [info script]] file_list.tcl]
set sources [read_file_list $file_list]

# SYNTHESIS
# the settings of synthesize_part in pnr_unit.sh; seed 0 is its draw
read_liberty {*}$libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}
# PNR_PARAMS gives the top's parameters as NAME=VALUE words, as for pnr_unit.sh
set param_flags {}
if {[info exists ::env(PNR_PARAMS)]} {
  foreach param $::env(PNR_PARAMS) {
    lappend param_flags -parameter $param
  }
}
read_rtl -top $top -define HX_ASAP7_MACROS=1 -define HX_ASAP7_CELLS=1 {*}$param_flags {*}$sources
set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc
synthesize -seed $seed

# REPORTS
# The estimate is what FLOW-040 rests on. report_checks times with ideal clocks and wires by
# fan-out alone, so its slacks are lower than the estimate's.
report_results > $out_dir/$top.results.txt
report_estimate -path_count 4 > $out_dir/$top.estimate.txt
report_checks -group_path_count 20 -format end > $out_dir/$top.ends.txt
report_checks -group_path_count 5 > $out_dir/$top.paths.txt
set index 0
set names [open $out_dir/$top.pairs.txt w]
foreach {from to} $pairs {
  puts $names "path$index from $from to $to"
  report_checks -from $from -to $to > $out_dir/$top.path$index.txt
  incr index
}
close $names

# Full-size synthesis of the detector at the slow corner, with the reports of its estimate.
# gatesyn synth_top.tcl TOP OUT_DIR SDC FILE_LIST THREADS LIBERTY..

lassign $argv top out_dir sdc file_list threads
set libs [lrange $argv 5 end]
if {$threads eq "" || [llength $libs] == 0} {
  error "usage: synth_top.tcl TOP OUT_DIR SDC FILE_LIST THREADS LIBERTY.."
}
file mkdir $out_dir

# SOURCES
set tools_dir [file dirname [info script]]
source [file join $tools_dir file_list.tcl]
set sources [read_file_list $file_list]

# SYNTHESIS
# the cells that the unit layouts may use, so that the estimate rests on them alone
set dont_use [read_file_list [file join $tools_dir dont_use.txt]]
if {[llength $dont_use] == 0} {
  error "dont_use.txt lists no cells"
}
read_liberty {*}$libs
set_dont_use $dont_use
read_rtl -top $top -define HX_ASAP7_MACROS=1 -define HX_ASAP7_CELLS=1 {*}$sources
set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc
synthesize
write_netlist $out_dir/$top.v

# REPORTS
# The estimate is the figure of the run (FLOW-040), and it gives the latest paths of each
# module. report_checks times with ideal clocks and wires by fan-out alone, so its list of
# endpoints below zero is longer than the estimate's.
report_cell_usage > $out_dir/$top.stat.txt
report_results > $out_dir/$top.results.txt
report_estimate -path_count 4 > $out_dir/$top.estimate.txt
report_checks -group_path_count 2000 -slack_max 0 -format end > $out_dir/$top.ends.txt
report_checks -group_path_count 20 > $out_dir/$top.paths.txt

# Sign-off figures of a routed unit, sourced after the final report of the flow.

set signoff_file $::env(REPORTS_DIR)/signoff.txt
set signoff [open $signoff_file w]

# UNROUTED NETS
# Every signal net with a driver and a load must carry a wire after detailed routing.
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] in {NULL {}}} {
    incr unrouted
    puts $signoff "unrouted_net [$net getName]"
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted"
puts $signoff "instances [llength [$block getInsts]]"

# SLACK AT EACH CORNER
foreach corner [sta::corners] {
  set name [$corner name]
  puts $signoff "setup_slack_$name [format %.1f [worst_slack -max -corner $name]]"
  puts $signoff "hold_slack_$name [format %.1f [worst_slack -min -corner $name]]"
}
close $signoff

# PATHS AND CHECKS
set paths_file $::env(REPORTS_DIR)/signoff_paths.rpt
foreach corner [sta::corners] {
  set name [$corner name]
  report_checks -path_delay max -corner $name -group_path_count 3 -fields {slew cap fanout} \
    -format full_clock_expanded >> $paths_file
  report_checks -path_delay min -corner $name -group_path_count 3 -fields {slew cap fanout} \
    -format full_clock_expanded >> $paths_file
}
check_setup -verbose >> $paths_file

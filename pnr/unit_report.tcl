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

# HOLD BUFFERS
# repair_timing names every buffer that it puts in for hold hold<N>, and sizing keeps the
# name, so the count is of the routed instances of that name.
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[regexp {(^|/)hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
}
puts $signoff "hold_buffers $hold_buffers"

# PORT CLOCK LATENCY
# The latency that the timer uses is read back from the constraints as they stand here.
# The range of the routed tree is given beside it, to show how far it moved after CTS.
set constraints_file $::env(REPORTS_DIR)/signoff.sdc
write_sdc -no_timestamp $constraints_file
set io_latency(early) missing
set io_latency(late) missing
set constraints [open $constraints_file r]
foreach line [split [read $constraints] "\n"] {
  if {[regexp {^set_clock_latency -source (-(early|late) )?([0-9.eE+-]+) .*clk_io} $line \
    -> option edge value]} {
    foreach side [expr {$edge eq "" ? {early late} : $edge}] {
      set io_latency($side) [format %.1f $value]
    }
  }
}
close $constraints
puts $signoff "io_latency_early $io_latency(early)"
puts $signoff "io_latency_late $io_latency(late)"
source [file join [file dirname [info script]] io_latency.tcl]
lassign [insertion_range] clock_pins tree_early tree_early_pin tree_late tree_late_pin
puts $signoff "tree_latency_early $tree_early"
puts $signoff "tree_latency_late $tree_late"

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

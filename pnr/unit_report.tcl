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

# PORT REFERENCE
# The port delays are read back from the constraints as they stand here, with the clock pins
# that they are referenced to. The latency of a corner is the earliest arrival of the early
# pins and the latest of the late pins there, as the timer takes them. The range of the routed
# tree is given beside it, to show how far it moved after CTS.
source [file join [file dirname [info script]] io_latency.tcl]
set constraints_file $::env(REPORTS_DIR)/signoff.sdc
write_sdc -no_timestamp $constraints_file
set constraints [open $constraints_file r]
set reference(early) {}
set reference(late) {}
set referenced [dict create]
foreach line [split [read $constraints] "\n"] {
  if {![regexp {^set_(input|output)_delay } $line]} {
    continue
  }
  if {![regexp {^set_(input|output)_delay [0-9.]+ -clock \[get_clocks \{clk\}\] -(max|min) -add_delay -reference_pin \[get_pins \{(.+)\}\] \[get_ports \{(.+)\}\]$} \
    $line -> direction edge pin port]} {
    close $constraints
    error "unit_report: port delay without a reference pin: $line"
  }
  # An input's maximum and an output's minimum delay count from the late pins.
  set side [expr {($direction eq "input") == ($edge eq "max") ? "late" : "early"}]
  lappend reference($side) $pin
  dict set referenced "$direction $port" $edge 1
}
close $constraints

# Every port but the clock must have both delays referenced to the tree.
set unreferenced 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set direction [expr {[get_property $port direction] eq "input" ? "input" : "output"}]
  set key "$direction [get_full_name $port]"
  if {![dict exists $referenced $key max] || ![dict exists $referenced $key min]} {
    incr unreferenced
  }
}
puts $signoff "unreferenced_ports $unreferenced"

set corner_names {}
foreach corner [sta::corners] {
  lappend corner_names [$corner name]
}
foreach side {early late} {
  foreach pin [lsort -unique $reference($side)] {
    set line "io_reference_$side $pin"
    foreach name $corner_names {
      lassign [pin_arrival [get_pins $pin] $name] pin_early pin_late
      append line " $name [format %.1f $pin_early]/[format %.1f $pin_late]"
      if {$side eq "early"} {
        if {![info exists latency($name,early)] || $pin_early < $latency($name,early)} {
          set latency($name,early) $pin_early
        }
      } elseif {![info exists latency($name,late)] || $pin_late > $latency($name,late)} {
        set latency($name,late) $pin_late
      }
    }
    puts $signoff $line
  }
}
set tree [tree_range]
foreach name $corner_names {
  if {$unreferenced == 0 && [info exists latency($name,early)] && [info exists latency($name,late)]} {
    puts $signoff "io_latency_$name [format %.1f $latency($name,early)]/[format %.1f $latency($name,late)]"
  } else {
    puts $signoff "io_latency_$name missing"
  }
  lassign [dict get $tree $name] early_pin early late_pin late
  puts $signoff "tree_latency_$name [format %.1f $early]/[format %.1f $late]"
  puts $signoff "tree_spread_$name [format %.1f [expr {$late - $early}]]"
  puts $signoff "tree_pins_$name $early_pin $late_pin"
}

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

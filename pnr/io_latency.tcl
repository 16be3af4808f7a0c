# Port delays referenced to the unit's own clock tree, corner by corner.

# clock_pins: every register and macro clock pin of clk.
proc clock_pins {} {
  set tree_clock [get_clocks clk]
  if {![get_property $tree_clock is_propagated]} {
    error "io_latency: clk is not propagated, so there is no tree to read"
  }

  # Every register here is clocked on the rising edge. A falling-edge one would need the
  # half period taken off its arrival, so it stops the step rather than be timed wrong.
  set falling [all_registers -fall_clock $tree_clock -clock_pins]
  if {[llength $falling] > 0} {
    error "io_latency: [llength $falling] registers are clocked on the falling edge"
  }
  set pins [all_registers -rise_clock $tree_clock -clock_pins]
  if {[llength $pins] == 0} {
    error "io_latency: no register clock pin on clk"
  }
  return $pins
}

# pin_arrival PIN CORNER: the early and late arrival of the rising clk edge at PIN in CORNER.
proc pin_arrival {pin corner} {
  sta::with_output_to_variable text {
    report_arrival -scene $corner -digits 3 $pin
  }
  foreach line [split $text "\n"] {
    if {[regexp {^\(clk \^\) r ([-0-9.]+):([-0-9.]+) } $line -> early late]} {
      return [list $early $late]
    }
  }
  error "io_latency: no rising clk arrival at [get_full_name $pin] in $corner: $text"
}

# tree_range: for every corner, the earliest and latest clock pin of the tree with their
# arrival, as a dict of corner to {early_pin early late_pin late}.
proc tree_range {} {
  set pins [clock_pins]
  set range [dict create]
  foreach corner [sta::corners] {
    set name [$corner name]
    set early ""
    set late ""
    foreach pin $pins {
      lassign [pin_arrival $pin $name] pin_early pin_late
      if {$early eq "" || $pin_early < $early} {
        set early $pin_early
        set early_pin [get_full_name $pin]
      }
      if {$late eq "" || $pin_late > $late} {
        set late $pin_late
        set late_pin [get_full_name $pin]
      }
    }
    dict set range $name [list $early_pin $early $late_pin $late]
  }
  return $range
}

# port_budget DIRECTION: the maximum and minimum delay that the constraints give every
# input or output on clk_io. Each must be one value for all ports, because the ports are
# moved to the tree with that value.
proc port_budget {direction} {
  set constraints_file [file join $::env(RESULTS_DIR) port_budget.sdc]
  write_sdc -no_timestamp $constraints_file
  set constraints [open $constraints_file r]
  set values(max) {}
  set values(min) {}
  foreach line [split [read $constraints] "\n"] {
    if {![string match "set_${direction}_delay *" $line]} {
      continue
    }
    if {![regexp "^set_${direction}_delay (\[0-9.\]+) -clock \\\[get_clocks \\{clk_io\\}\\\] -(max|min) " \
      $line -> value edge]} {
      close $constraints
      error "io_latency: unexpected port delay: $line"
    }
    lappend values($edge) $value
  }
  close $constraints
  file delete $constraints_file
  set budget {}
  foreach edge {max min} {
    set distinct [lsort -unique -real $values($edge)]
    if {[llength $distinct] != 1} {
      error "io_latency: $direction delays $edge on clk_io are '$distinct', not one value"
    }
    lappend budget [lindex $distinct 0]
  }
  return $budget
}

# reference_ports PINS DELAY COMMAND EDGE PORTS: sets the delay of PORTS on clk from each pin
# of PINS, the worse of them holding at each corner.
proc reference_ports {pins delay command edge ports} {
  set add {}
  foreach pin $pins {
    $command -$edge $delay -clock [get_clocks clk] -reference_pin [get_pins $pin] {*}$add $ports
    set add -add_delay
  }
}

# set_port_reference: moves every port delay from clk_io to the clock pins of the unit's tree.
# A check never launches at one corner and captures at the other, so each corner takes its own
# extremes. An input is launched from the latest pin for setup and the earliest for hold, and
# an output is captured at the earliest pin for setup and the latest for hold. The extreme
# pins of both corners are given with -add_delay, so that the worse one, which is that
# corner's own extreme, holds at each corner.
proc set_port_reference {} {
  lassign [port_budget input] input_max input_min
  lassign [port_budget output] output_max output_min
  set range [tree_range]
  set early_pins {}
  set late_pins {}
  dict for {corner extremes} $range {
    lassign $extremes early_pin early late_pin late
    lappend early_pins $early_pin
    lappend late_pins $late_pin
    puts "io_latency: $corner early $early ps at $early_pin, late $late ps at $late_pin"
  }
  set early_pins [lsort -unique $early_pins]
  set late_pins [lsort -unique $late_pins]

  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  reference_ports $late_pins $input_max set_input_delay max $inputs
  reference_ports $early_pins $input_min set_input_delay min $inputs
  reference_ports $early_pins $output_max set_output_delay max $outputs
  reference_ports $late_pins $output_min set_output_delay min $outputs

  # No delay is left on clk_io, which stood for the tree until it was built.
  delete_clock [get_clocks clk_io]
}

# Source latency of the port clock, taken from the unit's own clock tree.

# insertion_range: the earliest and latest clock arrival over every register and macro
# clock pin of clk and every corner, each with its pin.
proc insertion_range {} {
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
  set clock_pins [all_registers -rise_clock $tree_clock -clock_pins]
  if {[llength $clock_pins] == 0} {
    error "io_latency: no register clock pin on clk"
  }

  set early_latency ""
  set late_latency ""
  foreach pin $clock_pins {
    set early [get_property $pin arrival_min_rise]
    set late [get_property $pin arrival_max_rise]
    if {$early_latency eq "" || $early < $early_latency} {
      set early_latency $early
      set early_pin [get_full_name $pin]
    }
    if {$late_latency eq "" || $late > $late_latency} {
      set late_latency $late
      set late_pin [get_full_name $pin]
    }
  }
  return [list [llength $clock_pins] [format %.1f $early_latency] $early_pin \
    [format %.1f $late_latency] $late_pin]
}

# set_io_latency: gives clk_io the range as its early and late source latency.
# One SDC latency holds for every corner, so the early value comes from the fast corner and
# the late one from the slow corner, and every check at a port takes the pessimistic one. It
# is set with -source, because a virtual clock's latency set without it is dropped once the
# clocks are propagated. write_sdc then carries it into 4_cts.sdc and the stages after it.
proc set_io_latency {} {
  lassign [insertion_range] pins early early_pin late late_pin
  set_clock_latency -source -early $early [get_clocks clk_io]
  set_clock_latency -source -late $late [get_clocks clk_io]
  puts "io_latency: $pins clock pins, early $early ps at $early_pin, late $late ps at $late_pin"
}

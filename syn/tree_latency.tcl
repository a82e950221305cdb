# Clock arrival range at the register clock pins of one corner, for the
# io_clock latency of syn/cts_io_latency.tcl and syn/pnr_sta.tcl
proc tree_latency { corner } {
  sta::redirect_string_begin
  report_clock_latency -clocks core_clock -scenes $corner -digits 3
  set text [sta::redirect_string_end]
  if { ![regexp {rise -> rise\n.*?\n *(-?[0-9.]+) +(-?[0-9.]+) latency\n} $text -> min max] } {
    error "no rise latency of core_clock at $corner in:\n$text"
  }
  return [list $min $max]
}

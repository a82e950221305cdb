# Post-CTS step: give the virtual IO clock the latency of the built tree, then
# repair hold and setup as cts.tcl would (SKIP_CTS_REPAIR_TIMING is set so
# that repair sees the port latency)

source [file join [file dirname [info script]] tree_latency.tcl]

# Repair times every corner against this one latency, so io_clock spans the
# earliest arrival of any corner to the latest.  The clock nets are only
# estimated here and come out faster once routed, so make pnr-summary signs
# off each corner with the range of its own routed tree.
set latency_min ""
set latency_max ""
foreach corner $::env(CORNERS) {
  lassign [tree_latency $corner] min max
  puts "cts_io_latency: $corner tree [format %.1f $min] to [format %.1f $max]"
  if { $latency_min eq "" || $min < $latency_min } {
    set latency_min $min
  }
  if { $latency_max eq "" || $max > $latency_max } {
    set latency_max $max
  }
}
puts "cts_io_latency: io_clock latency min [format %.1f $latency_min] max [format %.1f $latency_max]"
set_clock_latency -min $latency_min [get_clocks io_clock]
set_clock_latency -max $latency_max [get_clocks io_clock]

# The default buffer limit of 20% of the instances is too low for a slice whose
# inputs are registered, because every input register is buffered for hold too.
# The latency above spans both corners, so at the slow corner an input path is
# padded for the skew from the fast tree to the slow one as well.
repair_timing_helper -max_buffer_percent $::env(MRD_HOLD_BUFFER_PERCENT)
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose

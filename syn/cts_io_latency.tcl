# Post-CTS step: give the virtual IO clock the latency of the built tree, then
# repair hold and setup as cts.tcl would (SKIP_CTS_REPAIR_TIMING is set so
# that repair sees the port latency)
set io_clock [get_clocks io_clock]
set latency_min ""
set latency_max ""
foreach pin [all_registers -clock_pins] {
  foreach {prop kind} {arrival_min_rise min arrival_max_rise max} {
    set value [get_property $pin $prop]
    if { $value eq "" } { continue }
    set current [set latency_$kind]
    if { $current eq "" || ($kind eq "min" && $value < $current) \
        || ($kind eq "max" && $value > $current) } {
      set latency_$kind $value
    }
  }
}
if { $latency_min eq "" || $latency_max eq "" } {
  error "cts_io_latency: no clock arrival at any register clock pin"
}
puts "cts_io_latency: io_clock latency min [format %.1f $latency_min] max [format %.1f $latency_max]"
set_clock_latency -min $latency_min $io_clock
set_clock_latency -max $latency_max $io_clock

# The default buffer limit of 20% of the instances is too low for a slice whose
# inputs are registered, because every input register is buffered for hold too
repair_timing_helper -max_buffer_percent 30
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose

# Timing of a laid-out unit at both corners, and its unrouted nets.
# Environment: MRD_WC_LIBS, MRD_BC_LIBS (liberty files), MRD_ODB, MRD_SDC,
# MRD_SPEF (empty: placement estimate, which the summary does not accept),
# MRD_RC (layer RC script for the estimate), MRD_OUT (figures), MRD_PATHS.
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(MRD_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(MRD_ODB)
read_sdc $::env(MRD_SDC)
set_propagated_clock [all_clocks]

if { $::env(MRD_SPEF) ne "" } {
  read_spef $::env(MRD_SPEF)
  set parasitics spef
} else {
  source $::env(MRD_RC)
  estimate_parasitics -placement
  set parasitics estimate
}

set out [open $::env(MRD_OUT) w]
puts $out "parasitics $parasitics"

proc note { text } {
  set file [open $::env(MRD_PATHS) a]
  puts $file $text
  close $file
}

# Worst slack over the path groups, and the number of violating endpoints
proc worst { delay args } {
  set paths [find_timing_paths -path_delay $delay {*}$args -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    return {none 0}
  }
  # Read the slack before the next search, which frees these paths
  set slack [format "%.2f" [get_property [lindex $paths 0] slack]]
  set violating [llength [find_timing_paths -path_delay $delay {*}$args \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]
  return [list $slack $violating]
}

source [file join [file dirname [info script]] tree_latency.tcl]

# The flow's own check: the io_clock latency of the SDC at both corners
file delete $::env(MRD_PATHS)
foreach {check delay} {setup max hold min} {
  puts $out "flow $check [lindex [worst $delay] 0]"
}

# Sign-off: each corner with the io_clock latency of its own tree.  A clock
# latency holds for every corner, and a latency set after set_mode went to the
# other mode in OpenSTA 3.1, so the corners are timed in turn.
foreach corner {WC BC} {
  lassign [tree_latency $corner] latency_min latency_max
  set_clock_latency -min $latency_min [get_clocks io_clock]
  set_clock_latency -max $latency_max [get_clocks io_clock]
  puts $out "latency $corner $latency_min $latency_max"
  foreach {check delay} {setup max hold min} {
    puts $out "$check $corner [worst $delay -corner $corner]"
    note "==== $check $corner, io_clock latency $latency_min to $latency_max"
    report_checks -path_delay $delay -corner $corner -fields {slew cap fanout} -digits 2 \
      >> $::env(MRD_PATHS)
  }
}

# A signal net with two or more pins and no wire is unrouted
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted $unrouted"
close $out
exit

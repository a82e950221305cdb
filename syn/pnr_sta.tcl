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

# Worst slack and violating endpoints per corner and check
file delete $::env(MRD_PATHS)
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if { [llength $worst] } {
      set slack [format "%.2f" [get_property [lindex $worst 0] slack]]
    } else {
      set slack none
    }
    set violating [llength [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]
    puts $out "$check $corner $slack $violating"
    note "==== $check $corner"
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

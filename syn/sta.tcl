# Pre-placement timing of one synthesized unit, slow corner.
# Environment: MRD_LIBS (liberty files), MRD_NETLIST, MRD_SDC, MRD_UNIT,
# MRD_MODULES (modules to time on their own), MRD_REPORT (output directory).
foreach lib $::env(MRD_LIBS) {
  read_liberty $lib
}
proc mrd_constrain { module } {
  set ::env(DESIGN_NAME) $module
  if { [llength [get_ports -quiet i_clk]] } {
    read_sdc $::env(MRD_SDC)
  } else {
    # Modules without a clock get the unit IO budget on a virtual clock
    create_clock -name core_clock -period 2409
    set_input_delay -max 1204.5 -clock core_clock [all_inputs]
    set_output_delay -max 1204.5 -clock core_clock [all_outputs]
  }
  # The synchronous resets fan out to every control or configuration register
  # and are not buffered before placement, so their paths into registers are
  # left to the placed design. A reset that reaches an output port is timed,
  # because the port budgets leave no time for a path through the unit.
  set data_pins [all_registers -data_pins]
  foreach reset {i_rst_n i_preset_n} {
    if { [llength [get_ports -quiet $reset]] && [llength $data_pins] } {
      set_false_path -from [get_ports $reset] -to $data_pins
    }
  }
}


set dir $::env(MRD_REPORT)
set summary [open $dir/sta_modules.tsv w]
puts $summary "module\tslack_all\tslack_reg2reg"
foreach module $::env(MRD_MODULES) {
  # Linking consumes the netlist, so it is read for every module
  read_verilog $::env(MRD_NETLIST)
  # A module left out of synthesis (MRD_BLACKBOXES) has no netlist
  if { [catch { link_design $module }] } {
    puts $summary "$module\tleft out\tleft out"
    continue
  }
  mrd_constrain $module
  puts -nonewline $summary "$module\t"
  set all [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
  if { [llength $all] } {
    puts -nonewline $summary [format "%.1f\t" [get_property [lindex $all 0] slack]]
  } else {
    puts -nonewline $summary "none\t"
  }
  set regs {}
  if { [llength [all_registers]] } {
    set regs [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack \
      -from [all_registers -clock_pins] -to [all_registers -data_pins]]
  }
  if { [llength $regs] } {
    puts $summary [format "%.1f" [get_property [lindex $regs 0] slack]]
  } else {
    puts $summary "none"
  }
  report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} \
    -digits 1 > $dir/sta_$module.txt
  if { $module eq $::env(MRD_UNIT) } {
    report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
      -format end -digits 1 > $dir/sta_unit_ends.txt
    report_tns -digits 1 > $dir/sta_unit_tns.txt
  }
}
close $summary
exit

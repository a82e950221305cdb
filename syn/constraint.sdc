# Mardin-CR unit constraints: 415 MHz on i_clk (ASAP7 time unit is ps)
current_design $::env(DESIGN_NAME)

set clk_name   core_clock
set clk_period 2409
create_clock -name $clk_name -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks $clk_name]

# Inputs come from, and outputs go to, registers of the neighbouring unit.
# The max delays split the period in halves, so a path that leaves one unit
# and enters the next meets the clock when both units meet their constraints,
# and a path from an input port straight to an output port gets no time at
# all.  For hold an output must not change before the edge, and an input is
# taken to change from the edge on, so the two minimum delays meet at zero.
# The neighbour's registers hang on the same clock tree as ours, so the port
# delays refer to a virtual clock whose latency syn/cts_io_latency.tcl sets to
# the spread of our own tree once it is built.  Against the ideal edge every
# input register would miss hold by the whole insertion delay.
set io_clk_name io_clock
create_clock -name $io_clk_name -period $clk_period
set_clock_uncertainty 50 [get_clocks $io_clk_name]

set in_ports  [all_inputs -no_clocks]
set out_ports [all_outputs]
set_input_delay  -max [expr {0.50 * $clk_period}] -clock $io_clk_name $in_ports
set_input_delay  -min 0 -clock $io_clk_name $in_ports
set_output_delay -max [expr {0.50 * $clk_period}] -clock $io_clk_name $out_ports
set_output_delay -min 0 -clock $io_clk_name $out_ports

# Registered boundaries.  Some paths cross a boundary with logic on both
# sides that does not fit in halves: the launch decode of mrd_ctl from its
# frame inputs to o_commit, o_commit_slot and o_cr_cfg (the marker rides on
# the word at the ADC input in the launch cycle), the block select of
# mrd_cr_cfg by the marker of mrd_nco, the frequency setting into the ramp
# product of mrd_nco, the derotated symbols of mrd_nco into the gather stage
# of mrd_sbps, and the tap read data of mrd_eqad that the partial tap write of
# mrd_ctl merges into o_tap_wdata in its completion cycle.
# The other end of each such boundary is held to a register instead.  A port
# listed as registered must reach, or come from, a register within 0.2 of the
# period, and its partner gets the other 0.8, so each pair still adds up to
# the period and each end is timed in its own unit.  Bits 7 to 0 of
# mrd_side_t are commit and commit_slot.
# The APB port of mrd_ctl is a top-level port, and its completer answers
# combinationally from the bus.  The SoC must therefore drive the bus from
# registers and capture PREADY, PRDATA and PSLVERR in registers, each within
# 0.2 of the period (doc/interface.rst, Ports).
# The slices of make synth are timed from their own ports.  Where the unit
# drives a slice input straight from a register of its own, that port is no
# unit boundary and is listed as coming from a register: the sample windows
# and taps of mrd_eq_mac, the samples of mrd_fe_skew and mrd_fe_iq, the block
# flags, settings and gathered windows of mrd_sbps_chain, and the window of
# each stage rotation, which comes from a register of the chain.
set side_in_marker {}
set side_out_marker {}
for {set bit 0} {$bit < 8} {incr bit} {
  lappend side_in_marker "i_side\[$bit\]"
  lappend side_out_marker "o_side\[$bit\]"
}
set registered_in {
  mrd_pilot  {i_format*}
  mrd_eqad   {i_format*}
  mrd_cr_cfg {i_cfg*}
}
dict set registered_in mrd_fe $side_in_marker
set registered_out {
  mrd_pilot {o_adc_sof o_adc_sof_slot* o_adc_sof_announced o_announce o_frame_lock}
  mrd_ctl   {o_nco_cfg*}
  mrd_eqad  {o_tap_rdata*}
}
dict set registered_out mrd_nco [concat $side_out_marker {o_x* o_y*}]
set from_registered {
  mrd_ctl    {i_adc_sof i_adc_sof_slot* i_adc_sof_announced i_announce i_frame_lock
              i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_tap_rdata*}
  mrd_cr_cfg {i_commit i_commit_slot*}
  mrd_nco    {i_cfg*}
  mrd_sbps   {i_x* i_y*}
  mrd_eq_mac {i_win_a* i_win_b* i_taps_a* i_taps_b*}
  mrd_fe_skew {i_i* i_q*}
  mrd_fe_iq  {i_i* i_q* i_out_valid}
  mrd_sbps_chain {i_blk i_est i_format* i_joint i_stages* i_z* i_win* i_coarse*}
  mrd_sbps_rotate {i_z*}
}
set to_registered {
  mrd_ctl {o_commit o_commit_slot* o_cr_cfg* o_prdata* o_pready o_pslverr}
}
set design $::env(DESIGN_NAME)
foreach {table command delay} [list \
    $registered_in set_input_delay 0.8 $registered_out set_output_delay 0.8 \
    $from_registered set_input_delay 0.2 $to_registered set_output_delay 0.2] {
  if { [dict exists $table $design] } {
    foreach pattern [dict get $table $design] {
      set ports [get_ports -quiet $pattern]
      if { [llength $ports] == 0 } {
        error "constraint.sdc: no port $pattern on $design"
      }
      $command -max [expr {$delay * $clk_period}] -clock $io_clk_name $ports
    }
  }
}

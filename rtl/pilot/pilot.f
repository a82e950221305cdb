rtl/pilot/mrd_pilot_pkg.sv
rtl/pilot/mrd_pilot_ref_pkg.sv
rtl/pilot/mrd_pilot_slicer.sv
rtl/pilot/mrd_pilot_argmax.sv
rtl/pilot/mrd_pilot_search.sv
rtl/pilot/mrd_pilot_pick.sv
rtl/pilot/mrd_pilot_track.sv
rtl/pilot/mrd_pilot_align.sv
rtl/pilot/mrd_pilot_demap.sv
rtl/pilot/mrd_pilot_evm_square.sv
rtl/pilot/mrd_pilot_evm_add.sv
rtl/pilot/mrd_pilot_evm.sv
rtl/pilot/mrd_pilot_adc.sv
rtl/pilot/mrd_pilot.sv

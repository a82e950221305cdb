rtl/eq/mrd_eq_mac.sv
rtl/eq/mrd_eq.sv
rtl/eq/mrd_eqad_pkg.sv
rtl/eq/mrd_eqad_taps.sv
rtl/eq/mrd_eqad_capture.sv
rtl/eq/mrd_eqad_error.sv
rtl/eq/mrd_eqad_step.sv
rtl/eq/mrd_eqad_rotate.sv
rtl/eq/mrd_eqad_guard.sv
rtl/eq/mrd_eqad_asym.sv
rtl/eq/mrd_eqad_phase.sv
rtl/eq/mrd_eqad.sv

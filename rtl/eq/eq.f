rtl/eq/mrd_eq_mac.sv
rtl/eq/mrd_eq.sv
rtl/eq/mrd_eqad_taps.sv
rtl/eq/mrd_eqad.sv

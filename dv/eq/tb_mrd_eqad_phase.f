rtl/lint_waivers.vlt
rtl/common/mrd_pkg.sv
rtl/common/mrd_reg_pkg.sv
rtl/gen/mrd_trig_pkg.sv
-f rtl/eq/eq.f
-Wno-UNUSEDSIGNAL
dv/eq/tb_mrd_eqad_phase.sv

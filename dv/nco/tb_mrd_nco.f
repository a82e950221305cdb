rtl/lint_waivers.vlt
rtl/common/mrd_pkg.sv
rtl/common/mrd_reg_pkg.sv
rtl/gen/mrd_trig_pkg.sv
rtl/common/mrd_trig_lookup.sv
-f rtl/nco/nco.f
dv/nco/tb_mrd_nco.sv

rtl/lint_waivers.vlt
dv/fe/tb_mrd_fe.vlt
rtl/common/mrd_pkg.sv
rtl/common/mrd_reg_pkg.sv
rtl/gen/mrd_skew_pkg.sv
-f rtl/fe/fe.f
dv/fe/tb_mrd_fe.sv

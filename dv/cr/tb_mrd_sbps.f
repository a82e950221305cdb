dv/cr/cr_lint.vlt
rtl/common/mrd_pkg.sv
rtl/common/mrd_reg_pkg.sv
rtl/gen/mrd_trig_pkg.sv
rtl/gen/mrd_acos_pkg.sv
rtl/common/mrd_ram_pkg.sv
rtl/common/mrd_ram_1r1w.sv
-f rtl/cr/sbps.f
-f dv/model/model.f
dv/cr/mrd_cr_tb_pkg.sv
dv/cr/tb_mrd_sbps.sv

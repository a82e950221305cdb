rtl/lint_waivers.vlt
dv/ctl/tb_mrd_ctl.vlt
rtl/common/mrd_pkg.sv
rtl/common/mrd_reg_pkg.sv
-f rtl/ctl/ctl.f
dv/ctl/tb_mrd_ctl_hdr.c
dv/ctl/tb_mrd_ctl.sv

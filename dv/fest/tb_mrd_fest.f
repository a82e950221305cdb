rtl/lint_waivers.vlt
-f rtl/mrd.f
dv/fest/tb_mrd_fest.sv

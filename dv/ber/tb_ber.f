-f rtl/mrd.f
dv/ber/tb_ber.vlt
dv/top/mrd_plant_pkg.sv
dv/top/mrd_fec_checker.sv
dv/top/mrd_apb_host.sv
dv/ber/tb_mrd_ber.sv

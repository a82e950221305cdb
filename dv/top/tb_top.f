-f rtl/mrd.f
dv/top/tb_top.vlt
+incdir+dv/top
+define+MRD_TOP_SCOREBOARD
dv/model/mrd_cr_model_pkg.sv
dv/model/mrd_pilot_model_pkg.sv
dv/top/mrd_top_scoreboard.sv
dv/top/mrd_plant_pkg.sv
dv/top/mrd_fec_checker.sv
dv/top/mrd_apb_host.sv
dv/top/tb_mrd_top.sv

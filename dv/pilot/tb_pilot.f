rtl/lint_waivers.vlt
rtl/common/mrd_pkg.sv
-f rtl/pilot/pilot.f
dv/model/mrd_pilot_model_pkg.sv
dv/pilot/tb_mrd_pilot.sv

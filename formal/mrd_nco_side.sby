# mrd_nco sideband: fields LAT_NCO cycles on, new-frequency flags and steps on the block grid, unbounded (PDR)
[tasks]
p16
p128

[options]
mode prove

[engines]
abc pdr

[script]
p16: read_slang --ignore-assertions mrd_pkg.sv mrd_reg_pkg.sv mrd_trig_pkg.sv mrd_trig_lookup.sv mrd_nco_sched.sv mrd_nco_ramp.sv mrd_nco_rot.sv mrd_nco.sv --top mrd_nco -G PARALLEL=16 --blackboxed-module mrd_nco_rot --blackboxed-module mrd_nco_ramp
p16: read_slang -D FORMAL mrd_pkg.sv mrd_reg_pkg.sv fv_mrd_nco_side.sv --top fv_mrd_nco_side -G PARALLEL=16
p128: read_slang --ignore-assertions mrd_pkg.sv mrd_reg_pkg.sv mrd_trig_pkg.sv mrd_trig_lookup.sv mrd_nco_sched.sv mrd_nco_ramp.sv mrd_nco_rot.sv mrd_nco.sv --top mrd_nco -G PARALLEL=128 --blackboxed-module mrd_nco_rot --blackboxed-module mrd_nco_ramp
p128: read_slang -D FORMAL mrd_pkg.sv mrd_reg_pkg.sv fv_mrd_nco_side.sv --top fv_mrd_nco_side -G PARALLEL=128
hierarchy -top fv_mrd_nco_side
cutpoint -blackbox
prep -top fv_mrd_nco_side

[files]
../rtl/common/mrd_pkg.sv
../rtl/common/mrd_reg_pkg.sv
../rtl/gen/mrd_trig_pkg.sv
../rtl/common/mrd_trig_lookup.sv
../rtl/nco/mrd_nco_sched.sv
../rtl/nco/mrd_nco_ramp.sv
../rtl/nco/mrd_nco_rot.sv
../rtl/nco/mrd_nco.sv
fv_mrd_nco_side.sv

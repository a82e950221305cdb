# mrd_eqad_step: one column walk writes every column once, in order, and each column sum takes every position exactly once, bounded at one walk (55 cycles)
[tasks]
p128
p64
p32

[options]
mode bmc
depth 55

[engines]
smtbmc yices

[script]
p128: read_slang --ignore-assertions mrd_pkg.sv mrd_eqad_pkg.sv mrd_eqad_step.sv fv_mrd_eqad_step_probe.sv --top fv_mrd_eqad_step_probe -G POSITIONS=32
p128: read_slang -D FORMAL mrd_pkg.sv mrd_eqad_pkg.sv fv_mrd_eqad_step.sv --top fv_mrd_eqad_step -G PARALLEL=128
p64: read_slang --ignore-assertions mrd_pkg.sv mrd_eqad_pkg.sv mrd_eqad_step.sv fv_mrd_eqad_step_probe.sv --top fv_mrd_eqad_step_probe -G POSITIONS=16
p64: read_slang -D FORMAL mrd_pkg.sv mrd_eqad_pkg.sv fv_mrd_eqad_step.sv --top fv_mrd_eqad_step -G PARALLEL=64
p32: read_slang --ignore-assertions mrd_pkg.sv mrd_eqad_pkg.sv mrd_eqad_step.sv fv_mrd_eqad_step_probe.sv --top fv_mrd_eqad_step_probe -G POSITIONS=8
p32: read_slang -D FORMAL mrd_pkg.sv mrd_eqad_pkg.sv fv_mrd_eqad_step.sv --top fv_mrd_eqad_step -G PARALLEL=32
hierarchy -top fv_mrd_eqad_step
proc
flatten
opt_clean
memory_map
opt_clean

[files]
../rtl/common/mrd_pkg.sv
../rtl/eq/mrd_eqad_pkg.sv
../rtl/eq/mrd_eqad_step.sv
fv_mrd_eqad_step_probe.sv
fv_mrd_eqad_step.sv

# Block tracking of mrd_sbps at 16 and 32 against the block grid, unbounded
# (k-induction, which needs the 30 cycles of the block flags), with the
# engines' data path cut
[tasks]
p16
p32

[options]
mode prove
depth 32

[engines]
smtbmc yices

[script]
p16: read_slang --ignore-assertions mrd_pkg.sv mrd_sbps_pkg.sv mrd_sbps_gather.sv mrd_sbps_rotate.sv mrd_sbps_cost.sv mrd_sbps_decide.sv mrd_sbps_chain.sv mrd_sbps.sv fv_mrd_sbps_probe.sv --top fv_mrd_sbps_probe -G PARALLEL=16 --blackboxed-module mrd_sbps_gather --blackboxed-module mrd_sbps_rotate --blackboxed-module mrd_sbps_cost --blackboxed-module mrd_sbps_decide
p16: read_slang -D FORMAL mrd_pkg.sv mrd_sbps_pkg.sv fv_mrd_sbps_grid.sv --top fv_mrd_sbps_grid -G PARALLEL=16
p32: read_slang --ignore-assertions mrd_pkg.sv mrd_sbps_pkg.sv mrd_sbps_gather.sv mrd_sbps_rotate.sv mrd_sbps_cost.sv mrd_sbps_decide.sv mrd_sbps_chain.sv mrd_sbps.sv fv_mrd_sbps_probe.sv --top fv_mrd_sbps_probe -G PARALLEL=32 --blackboxed-module mrd_sbps_gather --blackboxed-module mrd_sbps_rotate --blackboxed-module mrd_sbps_cost --blackboxed-module mrd_sbps_decide
p32: read_slang -D FORMAL mrd_pkg.sv mrd_sbps_pkg.sv fv_mrd_sbps_grid.sv --top fv_mrd_sbps_grid -G PARALLEL=32
hierarchy -top fv_mrd_sbps_grid
cutpoint -blackbox
proc
flatten
opt_clean
memory_map
opt_clean

[files]
../rtl/common/mrd_pkg.sv
../rtl/cr/mrd_sbps_pkg.sv
../rtl/cr/mrd_sbps_gather.sv
../rtl/cr/mrd_sbps_rotate.sv
../rtl/cr/mrd_sbps_cost.sv
../rtl/cr/mrd_sbps_decide.sv
../rtl/cr/mrd_sbps_chain.sv
../rtl/cr/mrd_sbps.sv
fv_mrd_sbps_probe.sv
fv_mrd_sbps_grid.sv

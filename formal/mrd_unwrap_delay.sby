# mrd_unwrap delay line at PARALLEL 16: sideband, data, block settings and new-frequency flag, step and far bit leave once at their latency, unbounded (k-induction)
[tasks]
p16

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
p16: read_slang -D FORMAL mrd_pkg.sv mrd_ram_pkg.sv mrd_trig_pkg.sv mrd_ram_1r1w.sv mrd_unwrap_delay.sv mrd_unwrap_chain.sv mrd_trig_lookup.sv mrd_unwrap_angle.sv mrd_unwrap_slot.sv mrd_unwrap_rotate.sv mrd_unwrap.sv fv_fakeregfile_64x64.sv fv_mrd_unwrap_delay.sv --top fv_mrd_unwrap_delay -G PARALLEL=16
# Flatten and map the RAMs to flops, so that the data bits the harness does not
# watch drop out of the model
prep -flatten -top fv_mrd_unwrap_delay
memory_map
opt_clean

[files]
../rtl/common/mrd_pkg.sv
../rtl/common/mrd_ram_pkg.sv
../rtl/gen/mrd_trig_pkg.sv
../rtl/common/mrd_ram_1r1w.sv
../rtl/cr/mrd_unwrap_delay.sv
../rtl/cr/mrd_unwrap_chain.sv
../rtl/common/mrd_trig_lookup.sv
../rtl/cr/mrd_unwrap_angle.sv
../rtl/cr/mrd_unwrap_slot.sv
../rtl/cr/mrd_unwrap_rotate.sv
../rtl/cr/mrd_unwrap.sv
fv_fakeregfile_64x64.sv
fv_mrd_unwrap_delay.sv

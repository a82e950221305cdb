# History chain, advance and its batch, block angles and quadrant count against the unwrap rule, at most one step per block, unbounded (k-induction)
[tasks]
p128
p16

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
p128: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=128
p16: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=16
prep -top fv_mrd_unwrap_chain

[files]
../rtl/common/mrd_pkg.sv
../rtl/cr/mrd_unwrap_chain.sv
fv_mrd_unwrap_chain.sv

# History chain, advance and its batch, block angles and quadrant count against the unwrap rule, at most one step per block, unbounded (k-induction)
[tasks]
p128
p16
p128_g1
p128_g2
p128_g3
p128_g4
p128_g5
p128_g6
p128_g7

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
p128: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=128
p128_g1: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=128 -G CHECK_GROUP=1
p128_g2: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=128 -G CHECK_GROUP=2
p128_g3: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=128 -G CHECK_GROUP=3
p128_g4: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=128 -G CHECK_GROUP=4
p128_g5: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=128 -G CHECK_GROUP=5
p128_g6: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=128 -G CHECK_GROUP=6
p128_g7: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=128 -G CHECK_GROUP=7
p16: read_slang -D FORMAL mrd_pkg.sv mrd_unwrap_chain.sv fv_mrd_unwrap_chain.sv --top fv_mrd_unwrap_chain -G PARALLEL=16
prep -top fv_mrd_unwrap_chain

[files]
../rtl/common/mrd_pkg.sv
../rtl/cr/mrd_unwrap_chain.sv
fv_mrd_unwrap_chain.sv

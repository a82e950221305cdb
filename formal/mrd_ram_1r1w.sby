# mrd_ram_1r1w: read returns the last write, at two sizes (WIDTH,DEPTH), unbounded (PDR)
[tasks]
w4_d6
w4_d8

[options]
mode prove

[engines]
abc pdr

[script]
w4_d6: read_slang --ignore-assertions mrd_ram_pkg.sv mrd_ram_1r1w.sv --top mrd_ram_1r1w -G WIDTH=4 -G DEPTH=6
w4_d6: read_slang -D FORMAL fv_mrd_ram_track.sv fv_mrd_ram_1r1w.sv --top fv_mrd_ram_1r1w -G WIDTH=4 -G DEPTH=6
w4_d8: read_slang --ignore-assertions mrd_ram_pkg.sv mrd_ram_1r1w.sv --top mrd_ram_1r1w -G WIDTH=4 -G DEPTH=8
w4_d8: read_slang -D FORMAL fv_mrd_ram_track.sv fv_mrd_ram_1r1w.sv --top fv_mrd_ram_1r1w -G WIDTH=4 -G DEPTH=8
prep -top fv_mrd_ram_1r1w
memory_map

[files]
../rtl/common/mrd_ram_pkg.sv
fv_mrd_ram_track.sv
../rtl/common/mrd_ram_1r1w.sv
fv_mrd_ram_1r1w.sv

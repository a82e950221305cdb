# Macro branch of the RAM wrappers (SYNTHESIS defined) on macro models, bounded at 12 cycles
[tasks]
ram_1p_w20_d512
ram_1r1w_w80_d64

[options]
mode bmc
depth 12
multiclock off

[engines]
smtbmc yices

[script]
ram_1p_w20_d512: read_slang -D FORMAL fv_fakeram7_256x32.sv --top fakeram7_256x32
ram_1p_w20_d512: read_slang -D SYNTHESIS --ignore-assertions mrd_ram_pkg.sv mrd_ram_1p.sv --top mrd_ram_1p -G WIDTH=20 -G DEPTH=512
ram_1p_w20_d512: read_slang -D FORMAL fv_mrd_ram_track.sv fv_mrd_ram_1p.sv --top fv_mrd_ram_1p -G WIDTH=20 -G DEPTH=512
ram_1p_w20_d512: prep -top fv_mrd_ram_1p
ram_1r1w_w80_d64: read_slang -D FORMAL fv_fakeregfile_64x64.sv --top fakeregfile_64x64
ram_1r1w_w80_d64: read_slang -D SYNTHESIS --ignore-assertions mrd_ram_pkg.sv mrd_ram_1r1w.sv --top mrd_ram_1r1w -G WIDTH=80 -G DEPTH=64
ram_1r1w_w80_d64: read_slang -D FORMAL fv_mrd_ram_track.sv fv_mrd_ram_1r1w.sv --top fv_mrd_ram_1r1w -G WIDTH=80 -G DEPTH=64
ram_1r1w_w80_d64: prep -top fv_mrd_ram_1r1w

[files]
../rtl/common/mrd_ram_pkg.sv
fv_mrd_ram_track.sv
../rtl/common/mrd_ram_1p.sv
../rtl/common/mrd_ram_1r1w.sv
fv_mrd_ram_1p.sv
fv_mrd_ram_1r1w.sv
fv_fakeram7_256x32.sv
fv_fakeregfile_64x64.sv

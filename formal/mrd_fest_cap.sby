# Capture of mrd_fest at PARALLEL 16 against a reference of the capture
# window and row, with the capture RAMs and the FFT back end cut, unbounded
# (PDR) at size 0 and at sizes 0 to 2, and the covers of a full capture and a gap
[tasks]
size0
sizes
cover

[options]
size0: mode prove
sizes: mode prove
cover: mode cover
cover: depth 40

[engines]
size0: abc pdr
sizes: abc pdr
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS --ignore-assertions mrd_pkg.sv mrd_ram_pkg.sv mrd_ram_1p.sv mrd_twiddle_pkg.sv mrd_fest_pkg.sv mrd_fest_cap.sv mrd_fest_pow4.sv mrd_fest_mem.sv mrd_fest_bfly.sv mrd_fest_peak.sv mrd_fest_side.sv mrd_fest_interp.sv mrd_fest.sv fv_mrd_fest_probe.sv --top fv_mrd_fest_probe -G PARALLEL=16 --blackboxed-module mrd_ram_1p --blackboxed-module mrd_fest_pow4 --blackboxed-module mrd_fest_mem --blackboxed-module mrd_fest_bfly --blackboxed-module mrd_fest_peak --blackboxed-module mrd_fest_side --blackboxed-module mrd_fest_interp
size0: read_slang -D FORMAL mrd_pkg.sv mrd_fest_pkg.sv fv_mrd_fest_cap.sv --top fv_mrd_fest_cap -G PARALLEL=16 -G SIZE_MAX=0
cover: read_slang -D FORMAL mrd_pkg.sv mrd_fest_pkg.sv fv_mrd_fest_cap.sv --top fv_mrd_fest_cap -G PARALLEL=16 -G SIZE_MAX=0
sizes: read_slang -D FORMAL mrd_pkg.sv mrd_fest_pkg.sv fv_mrd_fest_cap.sv --top fv_mrd_fest_cap -G PARALLEL=16 -G SIZE_MAX=2
hierarchy -top fv_mrd_fest_cap
cutpoint -blackbox
prep -top fv_mrd_fest_cap

[files]
../rtl/common/mrd_pkg.sv
../rtl/common/mrd_ram_pkg.sv
../rtl/common/mrd_ram_1p.sv
../rtl/gen/mrd_twiddle_pkg.sv
../rtl/fest/mrd_fest_pkg.sv
../rtl/fest/mrd_fest_cap.sv
../rtl/fest/mrd_fest_pow4.sv
../rtl/fest/mrd_fest_mem.sv
../rtl/fest/mrd_fest_bfly.sv
../rtl/fest/mrd_fest_peak.sv
../rtl/fest/mrd_fest_side.sv
../rtl/fest/mrd_fest_interp.sv
../rtl/fest/mrd_fest.sv
fv_mrd_fest_probe.sv
fv_mrd_fest_cap.sv

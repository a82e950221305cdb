# mrd_pilot decisions at PARALLEL 16 against a reference slicer and demapper,
# by k-induction at depth 8: with the search, pick, alignment, EVM and ADC-side
# blocks cut (any word plan), and whole. The covers reach a turned 16QAM word,
# a pilot and a frame start in the cut model.
[tasks]
cut
full
cover

[options]
cut: mode prove
cut: depth 8
full: mode prove
full: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
cut: read_slang -U SYNTHESIS --ignore-assertions mrd_pkg.sv mrd_pilot_pkg.sv mrd_pilot_ref_pkg.sv mrd_pilot_slicer.sv mrd_pilot_argmax.sv mrd_pilot_search.sv mrd_pilot_pick.sv mrd_pilot_track.sv mrd_pilot_align.sv mrd_pilot_demap.sv mrd_pilot_evm_square.sv mrd_pilot_evm_add.sv mrd_pilot_evm.sv mrd_pilot_adc.sv mrd_pilot.sv fv_mrd_pilot_probe.sv --top fv_mrd_pilot_probe -G PARALLEL=16 --blackboxed-module mrd_pilot_search --blackboxed-module mrd_pilot_pick --blackboxed-module mrd_pilot_align --blackboxed-module mrd_pilot_evm --blackboxed-module mrd_pilot_adc
cover: read_slang -U SYNTHESIS --ignore-assertions mrd_pkg.sv mrd_pilot_pkg.sv mrd_pilot_ref_pkg.sv mrd_pilot_slicer.sv mrd_pilot_argmax.sv mrd_pilot_search.sv mrd_pilot_pick.sv mrd_pilot_track.sv mrd_pilot_align.sv mrd_pilot_demap.sv mrd_pilot_evm_square.sv mrd_pilot_evm_add.sv mrd_pilot_evm.sv mrd_pilot_adc.sv mrd_pilot.sv fv_mrd_pilot_probe.sv --top fv_mrd_pilot_probe -G PARALLEL=16 --blackboxed-module mrd_pilot_search --blackboxed-module mrd_pilot_pick --blackboxed-module mrd_pilot_align --blackboxed-module mrd_pilot_evm --blackboxed-module mrd_pilot_adc
full: read_slang -U SYNTHESIS --ignore-assertions mrd_pkg.sv mrd_pilot_pkg.sv mrd_pilot_ref_pkg.sv mrd_pilot_slicer.sv mrd_pilot_argmax.sv mrd_pilot_search.sv mrd_pilot_pick.sv mrd_pilot_track.sv mrd_pilot_align.sv mrd_pilot_demap.sv mrd_pilot_evm_square.sv mrd_pilot_evm_add.sv mrd_pilot_evm.sv mrd_pilot_adc.sv mrd_pilot.sv fv_mrd_pilot_probe.sv --top fv_mrd_pilot_probe -G PARALLEL=16
read_slang -U SYNTHESIS -D FORMAL mrd_pkg.sv mrd_pilot_pkg.sv mrd_pilot_ref_pkg.sv fv_mrd_pilot.sv --top fv_mrd_pilot -G PARALLEL=16
hierarchy -top fv_mrd_pilot
cutpoint -blackbox
prep -top fv_mrd_pilot

[files]
../rtl/common/mrd_pkg.sv
../rtl/pilot/mrd_pilot_pkg.sv
../rtl/pilot/mrd_pilot_ref_pkg.sv
../rtl/pilot/mrd_pilot_slicer.sv
../rtl/pilot/mrd_pilot_argmax.sv
../rtl/pilot/mrd_pilot_search.sv
../rtl/pilot/mrd_pilot_pick.sv
../rtl/pilot/mrd_pilot_track.sv
../rtl/pilot/mrd_pilot_align.sv
../rtl/pilot/mrd_pilot_demap.sv
../rtl/pilot/mrd_pilot_evm_square.sv
../rtl/pilot/mrd_pilot_evm_add.sv
../rtl/pilot/mrd_pilot_evm.sv
../rtl/pilot/mrd_pilot_adc.sv
../rtl/pilot/mrd_pilot.sv
fv_mrd_pilot_probe.sv
fv_mrd_pilot.sv

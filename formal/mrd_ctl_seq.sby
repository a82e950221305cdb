# Acquisition sequencer with LOL_COUNT at PARALLEL 128 and state times of a few
# cycles, unbounded (PDR). progress and spread_commit hold the committed
# AVG_LOG2 to 7 or less (SPREAD of 1 to 64 cycles), because on the full range
# PDR took 7 minutes or more. spread_commit fails until SPREAD follows
# a commit that shortens it.
[tasks]
progress
count
spread_commit

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions mrd_pkg.sv mrd_reg_pkg.sv mrd_ctl_pkg.sv mrd_ctl_evm.sv mrd_ctl_mon.sv mrd_ctl_seq.sv --top mrd_ctl_seq --top mrd_ctl_mon -G PARALLEL=128 -G SETTLE_CYCLES=6 -G CMA_CYCLES=5 -G RDE_CYCLES=4 -G FEST_TIMEOUT=5 -G FRAME_TIMEOUT=7 -G ROWS_CYCLES=3 -G ROTATE_CYCLES=3
progress: read_slang -D FORMAL -D CHECK_PROGRESS mrd_pkg.sv mrd_reg_pkg.sv mrd_ctl_pkg.sv fv_mrd_ctl_seq.sv --top fv_mrd_ctl_seq -G PARALLEL=128 -G SETTLE_CYCLES=6 -G CMA_CYCLES=5 -G RDE_CYCLES=4 -G FEST_TIMEOUT=5 -G FRAME_TIMEOUT=7 -G ROWS_CYCLES=3 -G ROTATE_CYCLES=3 -G AVG_LOG2_LIMIT=7
count: read_slang -D FORMAL -D CHECK_COUNT mrd_pkg.sv mrd_reg_pkg.sv mrd_ctl_pkg.sv fv_mrd_ctl_seq.sv --top fv_mrd_ctl_seq -G PARALLEL=128 -G SETTLE_CYCLES=6 -G CMA_CYCLES=5 -G RDE_CYCLES=4 -G FEST_TIMEOUT=5 -G FRAME_TIMEOUT=7 -G ROWS_CYCLES=3 -G ROTATE_CYCLES=3
spread_commit: read_slang -D FORMAL -D CHECK_SPREAD_COMMIT mrd_pkg.sv mrd_reg_pkg.sv mrd_ctl_pkg.sv fv_mrd_ctl_seq.sv --top fv_mrd_ctl_seq -G PARALLEL=128 -G SETTLE_CYCLES=6 -G CMA_CYCLES=5 -G RDE_CYCLES=4 -G FEST_TIMEOUT=5 -G FRAME_TIMEOUT=7 -G ROWS_CYCLES=3 -G ROTATE_CYCLES=3 -G AVG_LOG2_LIMIT=7
prep -top fv_mrd_ctl_seq

[files]
../rtl/common/mrd_pkg.sv
../rtl/common/mrd_reg_pkg.sv
../rtl/ctl/mrd_ctl_pkg.sv
../rtl/ctl/mrd_ctl_evm.sv
../rtl/ctl/mrd_ctl_mon.sv
../rtl/ctl/mrd_ctl_seq.sv
fv_mrd_ctl_seq.sv

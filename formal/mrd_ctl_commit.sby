# Commit controller at PARALLEL 16 against a reference of shadows and marker, with both
# resets free, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions mrd_pkg.sv mrd_reg_pkg.sv mrd_ctl_pkg.sv mrd_ctl_commit.sv --top mrd_ctl_commit -G PARALLEL=16
read_slang -D FORMAL mrd_pkg.sv mrd_reg_pkg.sv mrd_ctl_pkg.sv fv_mrd_ctl_commit.sv --top fv_mrd_ctl_commit -G PARALLEL=16
prep -top fv_mrd_ctl_commit

[files]
../rtl/common/mrd_pkg.sv
../rtl/common/mrd_reg_pkg.sv
../rtl/ctl/mrd_ctl_pkg.sv
../rtl/ctl/mrd_ctl_commit.sv
fv_mrd_ctl_commit.sv

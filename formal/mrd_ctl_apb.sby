# APB completer against a transfer-level reference, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions mrd_pkg.sv mrd_reg_pkg.sv mrd_ctl_pkg.sv mrd_ctl_apb.sv --top mrd_ctl_apb
read_slang -D FORMAL mrd_pkg.sv mrd_reg_pkg.sv mrd_ctl_pkg.sv fv_mrd_ctl_apb.sv --top fv_mrd_ctl_apb
prep -top fv_mrd_ctl_apb

[files]
../rtl/common/mrd_pkg.sv
../rtl/common/mrd_reg_pkg.sv
../rtl/ctl/mrd_ctl_pkg.sv
../rtl/ctl/mrd_ctl_apb.sv
fv_mrd_ctl_apb.sv

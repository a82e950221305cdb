rtl/ctl/mrd_ctl_pkg.sv
rtl/ctl/mrd_ctl_apb.sv
rtl/ctl/mrd_ctl_cfg.sv
rtl/ctl/mrd_ctl_commit.sv
rtl/ctl/mrd_ctl_evm.sv
rtl/ctl/mrd_ctl_mon.sv
rtl/ctl/mrd_ctl_irq.sv
rtl/ctl/mrd_ctl_seq.sv
rtl/ctl/mrd_ctl.sv

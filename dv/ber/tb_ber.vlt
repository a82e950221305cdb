`verilator_config
// The testbench reads the tags in part and leaves o_irq and the wait-state count alone
lint_off -rule UNUSEDSIGNAL -file "*dv/ber/tb_mrd_ber.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/top/mrd_apb_host.sv"

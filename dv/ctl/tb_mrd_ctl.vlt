`verilator_config
// Testbench only: stimulus ports the unit ignores, and wide model bookkeeping
lint_off -rule UNUSEDSIGNAL -file "*dv/ctl/tb_mrd_ctl.sv"

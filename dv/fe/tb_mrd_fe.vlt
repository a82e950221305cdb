`verilator_config
// Model functions index small history arrays with int arguments
lint_off -rule UNUSEDSIGNAL -file "*dv/fe/tb_mrd_fe.sv"

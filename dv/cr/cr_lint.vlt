`verilator_config
// Shared packages carry constants for every unit
lint_off -rule UNUSEDPARAM -file "*rtl/common/mrd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/mrd_reg_pkg.sv"
// The model package holds several classes and constants for every test
lint_off -rule DECLFILENAME -file "*dv/model/mrd_cr_model_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dv/model/mrd_cr_model_pkg.sv"
// Class members and block fields read only in part
lint_off -rule UNUSEDSIGNAL -file "*dv/model/mrd_cr_model_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/cr/tb_mrd_*.sv"
lint_off -rule DECLFILENAME -file "*dv/cr/tb_mrd_*.sv"
lint_off -rule DECLFILENAME -file "*dv/cr/mrd_cr_tb_pkg.sv"

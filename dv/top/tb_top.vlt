`verilator_config
// The model package holds several classes, and reads block fields in part
lint_off -rule DECLFILENAME -file "*dv/model/mrd_cr_model_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/mrd_cr_model_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dv/model/mrd_cr_model_pkg.sv"
// The scoreboard takes the whole committed settings and reads the format only
lint_off -rule UNUSEDSIGNAL -file "*dv/top/mrd_top_scoreboard.sv"

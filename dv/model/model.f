dv/model/mrd_cr_model_pkg.sv

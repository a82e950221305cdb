rtl/cr/mrd_sbps_pkg.sv
rtl/cr/mrd_sbps_gather.sv
rtl/cr/mrd_sbps_rotate.sv
rtl/cr/mrd_sbps_cost.sv
rtl/cr/mrd_sbps_decide.sv
rtl/cr/mrd_sbps_chain.sv
rtl/cr/mrd_sbps.sv

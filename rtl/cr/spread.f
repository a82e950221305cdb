rtl/cr/mrd_spread_gather.sv
rtl/cr/mrd_spread_pow4.sv
rtl/cr/mrd_spread_sample.sv
rtl/cr/mrd_spread_avg.sv
rtl/cr/mrd_spread_norm.sv
rtl/cr/mrd_spread_theta.sv
rtl/cr/mrd_spread.sv

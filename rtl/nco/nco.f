rtl/nco/mrd_nco_sched.sv
rtl/nco/mrd_nco_ramp.sv
rtl/nco/mrd_nco_rot.sv
rtl/nco/mrd_nco.sv

rtl/cr/mrd_unwrap_delay.sv
rtl/cr/mrd_unwrap_chain.sv
rtl/cr/mrd_unwrap_angle.sv
rtl/cr/mrd_unwrap_slot.sv
rtl/cr/mrd_unwrap_rotate.sv
rtl/cr/mrd_unwrap.sv

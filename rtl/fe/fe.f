rtl/fe/mrd_fe_dc.sv
rtl/fe/mrd_fe_skew_slot.sv
rtl/fe/mrd_fe_skew.sv
rtl/fe/mrd_fe_iq_slot.sv
rtl/fe/mrd_fe_iq.sv
rtl/fe/mrd_fe.sv

rtl/gen/mrd_twiddle_pkg.sv
rtl/fest/mrd_fest_pkg.sv
rtl/fest/mrd_fest_cap.sv
rtl/fest/mrd_fest_pow4.sv
rtl/fest/mrd_fest_mem.sv
rtl/fest/mrd_fest_bfly.sv
rtl/fest/mrd_fest_peak.sv
rtl/fest/mrd_fest_side.sv
rtl/fest/mrd_fest_interp.sv
rtl/fest/mrd_fest.sv

rtl/ted/mrd_ted_pkg.sv
rtl/ted/mrd_ted_df.sv
rtl/ted/mrd_ted_mm.sv
rtl/ted/mrd_ted_loop.sv
rtl/ted/mrd_ted.sv

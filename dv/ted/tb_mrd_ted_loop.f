rtl/lint_waivers.vlt
-f rtl/mrd.f
-Wno-UNUSEDSIGNAL
-Wno-UNUSEDPARAM
-Wno-WIDTHEXPAND
-Wno-WIDTHTRUNC
dv/ted/tb_mrd_ted_loop.sv

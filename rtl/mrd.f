// Mardin-CR RTL file list, in compile order (packages first).
// Paths are relative to the repository root; read by Verilator, slang,
// Yosys read_slang and scripts.  One file a line; '//' starts a comment.

// Shared packages
rtl/common/mrd_pkg.sv
rtl/common/mrd_reg_pkg.sv
rtl/common/mrd_ram_pkg.sv

// Generated tables (scripts/gen_tables.py)
rtl/gen/mrd_trig_pkg.sv
rtl/gen/mrd_acos_pkg.sv
rtl/gen/mrd_rsqrt_pkg.sv
rtl/gen/mrd_skew_pkg.sv

// Common blocks
rtl/common/mrd_ram_1p.sv
rtl/common/mrd_ram_1r1w.sv
rtl/common/mrd_trig_lookup.sv

// Front end (rtl/fe)
-f rtl/fe/fe.f

// Equalizer (rtl/eq)
-f rtl/eq/eq.f

// NCO (rtl/nco)
-f rtl/nco/nco.f

// Frequency estimator (rtl/fest)
-f rtl/fest/fest.f

// Carrier recovery (rtl/cr)
rtl/cr/mrd_cr_cfg.sv
-f rtl/cr/sbps.f
-f rtl/cr/spread.f
-f rtl/cr/unwrap.f

// Pilot (rtl/pilot)
-f rtl/pilot/pilot.f

// Timing loop (rtl/ted)
-f rtl/ted/ted.f

// Control and registers (rtl/ctl)
-f rtl/ctl/ctl.f

// Top (rtl/top)
rtl/top/mrd_top.sv

`verilator_config
// Lint waivers (Verilator config) for the Mardin-CR RTL, used by make lint and make test.
// Rules: one waiver per rule and file (or lines), each with a comment saying why.
// Prefer fixing the code; add a waiver only where the code is right as it is.
// Syntax: lint_off -rule RULE -file "*rtl/dir/file.sv" [-lines N[-M]]

// Packages: rtl/mrd.f is one file list, so lint of any top elaborates every package in it,
// and each top uses only a subset of their constants (shared, generated and unit packages).
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"

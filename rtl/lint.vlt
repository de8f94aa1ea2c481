`verilator_config
// package constants are shared by every unit, and a build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/mth_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mth_cordic_pkg.sv"
// frame_context takes the whole shot record and keeps only the fields of a frame
lint_off -rule UNUSEDSIGNAL -file "*rtl/mth_pkg.sv" -match "*'record'*"

`verilator_config
// The package carries constants for every unit, so a single unit build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/common/wz_pkg.sv"

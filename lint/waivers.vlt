`verilator_config
// The package carries constants for every unit, so a single unit build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*wz_pkg.sv"
// Assertions use the asynchronous reset in disable iff, which is the intended use.
lint_off -rule SYNCASYNCNET
// The job table field name is a C++ word only in Verilator's generated model, which renames it.
lint_off -rule SYMRSVDWORD -file "*wz_pkg.sv" -match "*abort*"
// The UCI packages carry constants for every UCI unit and their benches.
lint_off -rule UNUSEDPARAM -file "*rtl/uci/*_pkg.sv"
// The slot state field name is a C++ word only in Verilator's generated model, which renames it.
lint_off -rule SYMRSVDWORD -file "*wz_uci_pkg.sv" -match "*abort*"

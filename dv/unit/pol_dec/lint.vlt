`verilator_config
// The shared packages carry constants for every unit, so a single unit build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*wz_uci_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*wz_pkg.sv"
// The job table field name is a C++ word only in Verilator's generated model, which renames it.
lint_off -rule SYMRSVDWORD -file "*wz_uci_pkg.sv" -match "*abort*"

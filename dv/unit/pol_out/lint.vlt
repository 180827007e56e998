`verilator_config
// The UCI package carries constants for every UCI unit, so a single unit build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*wz_uci_pkg.sv"
// The slot state field name is a C++ word only in Verilator's generated model, which renames it.
lint_off -rule SYMRSVDWORD -file "*wz_uci_pkg.sv" -match "*abort*"

`verilator_config
// The UCI package and the sequence tables carry constants for every UCI unit.
lint_off -rule UNUSEDPARAM -file "*wz_uci_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*wz_pol_seq_pkg.sv"
// The slot state field name is a C++ word only in Verilator's generated model, which renames it.
lint_off -rule SYMRSVDWORD -file "*wz_uci_pkg.sv" -match "*abort*"

`verilator_config
// A unit built alone does not read every field the package's validation function is given.
lint_off -rule UNUSEDSIGNAL -file "*wz_pkg.sv" -match "*function variable*"

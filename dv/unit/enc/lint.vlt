`verilator_config
// The shared package's validation helper reads only some descriptor fields, and is not called here.
lint_off -rule UNUSEDSIGNAL -file "*wz_pkg.sv"
// The write-back order table belongs to the decoder, the encoder only reads the edge tables.
lint_off -rule UNUSEDPARAM -file "*wz_ldpc_rom_pkg.sv" -match "*EDGE_WR*"

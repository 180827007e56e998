[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS wz_pkg.sv wz_uci_pkg.sv wz_pol_sel.sv wz_formal_pol_sel_rank.sv --top wz_formal_pol_sel_rank
prep -top wz_formal_pol_sel_rank

[files]
../../../rtl/common/wz_pkg.sv
../../../rtl/uci/wz_uci_pkg.sv
../../../rtl/uci/wz_pol_sel.sv
wz_formal_pol_sel_ports.svh
wz_formal_pol_sel_dut.svh
wz_formal_pol_sel_rank.sv

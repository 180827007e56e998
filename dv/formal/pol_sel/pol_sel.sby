[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -G PATHS=4 -G METRIC_W=3 wz_pkg.sv wz_uci_pkg.sv wz_pol_sel.sv wz_formal_pol_count.sv wz_formal_pol_sel.sv --top wz_formal_pol_sel
prep -top wz_formal_pol_sel

[files]
../../../rtl/common/wz_pkg.sv
../../../rtl/uci/wz_uci_pkg.sv
../../../rtl/uci/wz_pol_sel.sv
wz_formal_pol_count.sv
wz_formal_pol_sel_ports.svh
wz_formal_pol_sel_dut.svh
wz_formal_pol_sel.sv

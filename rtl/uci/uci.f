rtl/uci/wz_uci_pkg.sv
rtl/uci/wz_pol_seq_pkg.sv
rtl/uci/wz_pol_cons.sv

rtl/uci/wz_uci_pkg.sv

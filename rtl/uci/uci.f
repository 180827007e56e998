rtl/uci/wz_uci_pkg.sv
rtl/uci/wz_pol_out_pkg.sv
rtl/uci/wz_pol_out_pack.sv
rtl/uci/wz_pol_out_wr.sv
rtl/uci/wz_pol_out.sv
rtl/uci/wz_ucq_code.sv
rtl/uci/wz_ucq_regs.sv
rtl/uci/wz_ucq.sv

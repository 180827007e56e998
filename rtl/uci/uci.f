rtl/uci/wz_uci_pkg.sv
rtl/uci/wz_pol_dec_pkg.sv
rtl/uci/wz_pol_fg.sv
rtl/uci/wz_pol_sel.sv
rtl/uci/wz_pol_ptr.sv
rtl/uci/wz_pol_ctl.sv
rtl/uci/wz_pol_mask.sv
rtl/uci/wz_pol_llr.sv
rtl/uci/wz_pol_psum.sv
rtl/uci/wz_pol_path.sv
rtl/uci/wz_pol_trace.sv
rtl/uci/wz_pol_dec.sv

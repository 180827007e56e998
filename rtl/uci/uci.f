rtl/uci/wz_uci_pkg.sv
rtl/uci/wz_pol_out_pkg.sv
rtl/uci/wz_pol_out_pack.sv
rtl/uci/wz_pol_out_wr.sv
rtl/uci/wz_pol_out.sv
rtl/uci/wz_pol_seq_pkg.sv
rtl/uci/wz_pol_cons.sv
rtl/uci/wz_pol_chbuf_bank.sv
rtl/uci/wz_pol_chbuf.sv
rtl/uci/wz_pol_src_pkg.sv
rtl/uci/wz_pol_src_rd.sv
rtl/uci/wz_pol_src_walk.sv
rtl/uci/wz_pol_src.sv
rtl/uci/wz_ucq_code.sv
rtl/uci/wz_ucq_regs.sv
rtl/uci/wz_ucq.sv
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
rtl/uci/wz_uci.sv

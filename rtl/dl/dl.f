rtl/dl/wz_enc_pkg.sv
rtl/dl/wz_enc_src_rd.sv
rtl/dl/wz_enc_src_col.sv
rtl/dl/wz_enc_src.sv
rtl/dl/wz_enc_rot.sv
rtl/dl/wz_enc_par.sv
rtl/dl/wz_enc.sv
rtl/dl/wz_dlq_regs.sv
rtl/dl/wz_dlq.sv
rtl/dl/wz_apb_page.sv
rtl/dl/wz_rm_pkg.sv
rtl/dl/wz_rm_row.sv
rtl/dl/wz_rm_wr.sv
rtl/dl/wz_rm.sv
rtl/dl/wz_sys_arb.sv

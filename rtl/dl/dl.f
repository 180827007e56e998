rtl/dl/wz_enc_pkg.sv
rtl/dl/wz_enc_src_rd.sv
rtl/dl/wz_enc_src_col.sv
rtl/dl/wz_enc_src.sv
rtl/dl/wz_enc_rot.sv
rtl/dl/wz_enc_par.sv
rtl/dl/wz_enc.sv

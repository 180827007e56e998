rtl/out/wz_out_pkg.sv
rtl/out/wz_out_rob.sv
rtl/out/wz_out_wr.sv
rtl/out/wz_out_blk.sv
rtl/out/wz_out_cmpl.sv
rtl/out/wz_out.sv

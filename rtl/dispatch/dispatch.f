rtl/dispatch/wz_sb_buf.sv
rtl/dispatch/wz_dispatch.sv

rtl/rr/wz_rr_row.sv
rtl/rr/wz_rr_rows.sv
rtl/rr/wz_rr_rmw.sv
rtl/rr/wz_rr.sv

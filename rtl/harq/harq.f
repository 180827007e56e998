rtl/harq/wz_harq_pkg.sv
rtl/harq/wz_harq_crc32.sv
rtl/harq/wz_harq_pf.sv
rtl/harq/wz_harq_wb_issue.sv
rtl/harq/wz_harq_wb_beats.sv
rtl/harq/wz_harq_wb.sv
rtl/harq/wz_harq.sv

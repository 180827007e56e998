rtl/jobq/wz_jobq_regs.sv
rtl/jobq/wz_jobq_hmask.sv
rtl/jobq/wz_jobq.sv

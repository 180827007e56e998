rtl/jobq/wz_jobq_pkg.sv
rtl/jobq/wz_jobq_regs.sv
rtl/jobq/wz_jobq_hmask.sv
rtl/jobq/wz_jobq_entry.sv
rtl/jobq/wz_jobq_table.sv
rtl/jobq/wz_jobq_stage.sv
rtl/jobq/wz_jobq_sched.sv
rtl/jobq/wz_jobq.sv

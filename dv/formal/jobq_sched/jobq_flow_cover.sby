[options]
mode cover
depth 22

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS wz_pkg.sv wz_jobq_pkg.sv wz_ring_fetch.sv wz_seg_val.sv wz_jobq_stage.sv wz_jobq_sched.sv wz_formal_jobq_flow.sv --top wz_formal_jobq_flow
prep -top wz_formal_jobq_flow
memory_map

[files]
../../../rtl/common/wz_pkg.sv
../../../rtl/jobq/wz_jobq_pkg.sv
../../../rtl/common/wz_ring_fetch.sv
../../../rtl/common/wz_seg_val.sv
../../../rtl/jobq/wz_jobq_stage.sv
../../../rtl/jobq/wz_jobq_sched.sv
wz_formal_jobq_check.svh
wz_formal_jobq_flow.sv

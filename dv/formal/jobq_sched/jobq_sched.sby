[options]
mode bmc
depth 25

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS wz_pkg.sv wz_jobq_pkg.sv wz_jobq_sched.sv wz_formal_jobq_sched.sv --top wz_formal_jobq_sched
prep -top wz_formal_jobq_sched
memory_map

[files]
../../../rtl/common/wz_pkg.sv
../../../rtl/jobq/wz_jobq_pkg.sv
../../../rtl/jobq/wz_jobq_sched.sv
wz_formal_jobq_check.svh
wz_formal_jobq_sched.sv

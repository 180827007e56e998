[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS wz_pkg.sv wz_jobq_hmask.sv wz_formal_hmask.sv
prep -top wz_formal_hmask

[files]
../../../rtl/common/wz_pkg.sv
../../../rtl/jobq/wz_jobq_hmask.sv
wz_formal_hmask.sv

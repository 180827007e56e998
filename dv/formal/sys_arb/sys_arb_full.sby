[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS wz_pkg.sv wz_fifo.sv wz_sys_arb.sv wz_formal_sys_arb.sv -G N=8 --top wz_formal_sys_arb
prep -top wz_formal_sys_arb
memory_map

[files]
../../../rtl/common/wz_pkg.sv
../../../rtl/common/wz_fifo.sv
../../../rtl/dl/wz_sys_arb.sv
wz_formal_sys_arb.sv

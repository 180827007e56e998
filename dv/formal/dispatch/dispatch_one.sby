[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G ENGINE_COUNT=1 -D FORMAL -D SYNTHESIS wz_pkg.sv wz_fifo.sv wz_sb_buf_stub.sv wz_dispatch.sv wz_formal_dispatch.sv
prep -top wz_formal_dispatch
memory_map

[files]
../../../rtl/common/wz_pkg.sv
../../../rtl/common/wz_fifo.sv
wz_sb_buf_stub.sv
../../../rtl/dispatch/wz_dispatch.sv
wz_formal_dispatch.sv

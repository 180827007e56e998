[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS wz_fifo.sv wz_formal_fifo.sv
prep -top wz_formal_fifo
memory_map

[files]
../../../rtl/common/wz_fifo.sv
wz_formal_fifo.sv

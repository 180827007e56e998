[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS wz_bitpack.sv wz_formal_bitpack.sv
prep -top wz_formal_bitpack

[files]
../../../rtl/crc/wz_bitpack.sv
wz_formal_bitpack.sv

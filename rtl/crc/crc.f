rtl/crc/wz_crc.sv
rtl/crc/wz_bitpack.sv

rtl/common/wz_ram_macro_1r1w.sv
rtl/common/wz_ram_macro_1rw.sv

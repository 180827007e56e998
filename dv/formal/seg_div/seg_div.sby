[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS wz_seg_div.sv wz_formal_seg_div.sv
prep -top wz_formal_seg_div

[files]
../../../rtl/seg/wz_seg_div.sv
wz_formal_seg_div.sv

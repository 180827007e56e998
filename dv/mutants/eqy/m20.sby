[tasks]
bmc
reach
prove

[options]
bmc: mode bmc
bmc: depth 36
reach: mode cover
reach: depth 36
prove: mode prove

[engines]
bmc: smtbmc
reach: smtbmc
prove: abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS wz_pkg.sv wz_seg_div_abstract.sv wz_seg.sv wz_formal_seg_m20.sv --top wz_formal_seg_m20
prep -top wz_formal_seg_m20

[files]
gold/rtl/common/wz_pkg.sv
wz_seg_div_abstract.sv
gold/rtl/seg/wz_seg.sv
wz_formal_seg_m20.sv

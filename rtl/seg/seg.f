rtl/seg/wz_seg_div.sv
rtl/seg/wz_seg.sv
rtl/seg/wz_seg_arb.sv

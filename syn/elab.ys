# Whole-design read and structural checks, at 64 lanes
read_slang -D SYNTHESIS -f rtl/wz.f syn/wz_elab_top.sv --top wz_elab_top
hierarchy -check -top wz_elab_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat

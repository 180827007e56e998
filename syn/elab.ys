read_slang -D SYNTHESIS -f rtl/wz.f --top wz_top
hierarchy -check -top wz_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat

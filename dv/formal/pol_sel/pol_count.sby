[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -G CANDS=8 -G CHECK=1 wz_formal_pol_count.sv --top wz_formal_pol_count
prep -top wz_formal_pol_count

[files]
wz_formal_pol_count.sv

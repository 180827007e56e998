[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 6

[engines]
prove: smtbmc bitwuzla
reach: smtbmc

[script]
read_slang -D FORMAL -D SYNTHESIS wz_pkg.sv wz_uci_pkg.sv wz_pol_seq_pkg.sv wz_ram_1r1w_tied.sv wz_pol_cons.sv mutant.sv wz_formal_cons_miter.sv --top wz_formal_cons_miter
prep -top wz_formal_cons_miter

[files]
gold/rtl/common/wz_pkg.sv
gold/rtl/uci/wz_uci_pkg.sv
gold/rtl/uci/wz_pol_seq_pkg.sv
wz_ram_1r1w_tied.sv
gold/rtl/uci/wz_pol_cons.sv
mutant.sv
wz_formal_cons_miter.sv

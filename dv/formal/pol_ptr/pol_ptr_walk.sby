[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -D PTR_WALK wz_pkg.sv wz_uci_pkg.sv wz_pol_dec_pkg.sv wz_pol_ptr.sv wz_pol_ctl.sv wz_formal_pol_ptr.sv --top wz_formal_pol_ptr
prep -top wz_formal_pol_ptr

[files]
../../../rtl/common/wz_pkg.sv
../../../rtl/uci/wz_uci_pkg.sv
../../../rtl/uci/wz_pol_dec_pkg.sv
../../../rtl/uci/wz_pol_ptr.sv
../../../rtl/uci/wz_pol_ctl.sv
wz_formal_pol_ptr.sv

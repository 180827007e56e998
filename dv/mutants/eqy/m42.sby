[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 24

[engines]
prove: abc pdr
reach: smtbmc

[script]
read_slang -D FORMAL -D SYNTHESIS wz_pkg.sv wz_ring_fetch.sv wz_ring_regs.sv wz_ring_cmpl.sv wz_dlq_regs.sv wz_dlq.sv wz_formal_dlq_m42.sv --top wz_formal_dlq_m42
prep -top wz_formal_dlq_m42

[files]
gold/rtl/common/wz_pkg.sv
gold/rtl/common/wz_ring_fetch.sv
gold/rtl/common/wz_ring_regs.sv
gold/rtl/common/wz_ring_cmpl.sv
gold/rtl/dl/wz_dlq_regs.sv
gold/rtl/dl/wz_dlq.sv
wz_formal_dlq_m42.sv

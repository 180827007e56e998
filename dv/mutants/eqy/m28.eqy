# ro_final_q differs between the designs from a start until the next entry
# into ST_RO_START, so it is left unmatched together with the state register
# and ro_begin, which gates every read of it. A matched ro_begin would be a
# free input of the partitions that read ro_final_q.
[gold]
read_slang -D SYNTHESIS @GOLD@ --top wz_ldpc_ctl
prep -top wz_ldpc_ctl
memory_map

[gate]
read_slang -D SYNTHESIS @GATE@ --top wz_ldpc_ctl
prep -top wz_ldpc_ctl
memory_map

[match wz_ldpc_ctl]
gold-nomatch ro_final_q
gold-nomatch state_q
gold-nomatch ro_begin
gold-nomatch release_wait
gold-nomatch release_block

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 900

# The mutated reset value reaches wz_engine through ro_start_o, so the
# designs are compared at the ports of a 32-lane engine.
[gold]
read_slang -D SYNTHESIS @GOLD@ wz_eqy_engine.sv --top wz_eqy_engine
prep -top wz_eqy_engine
memory_map

[gate]
read_slang -D SYNTHESIS @GATE@ wz_eqy_engine.sv --top wz_eqy_engine
prep -top wz_eqy_engine
memory_map

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 900

rtl/engine/wz_ldpc_rom_pkg.sv
rtl/engine/wz_ldpc_msg_pkg.sv
rtl/engine/wz_ldpc_shift.sv
rtl/engine/wz_ldpc_cnu.sv
rtl/engine/wz_ldpc_dp.sv
rtl/engine/wz_ldpc_snap.sv
rtl/engine/wz_ldpc_front.sv
rtl/engine/wz_ldpc_rot.sv
rtl/engine/wz_ldpc_term.sv
rtl/engine/wz_ldpc_ctl.sv
rtl/engine/wz_engine.sv

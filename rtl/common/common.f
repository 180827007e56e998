rtl/common/wz_pkg.sv
rtl/common/wz_ring_pkg.sv
rtl/common/wz_rst_sync.sv
rtl/common/wz_ram_1r1w.sv
rtl/common/wz_ram_1rw.sv
rtl/common/wz_fifo.sv
rtl/common/wz_w_issue.sv
rtl/common/wz_fifo_ram.sv
rtl/common/wz_ring_fetch.sv
rtl/common/wz_ring_regs.sv
rtl/common/wz_ring_cmpl.sv
rtl/common/wz_ring_slot.sv
rtl/common/wz_ring_jobs.sv
rtl/common/wz_ring_queue.sv
rtl/common/wz_seg_val.sv

-f rtl/common/common.f
-f rtl/crc/crc.f
-f rtl/seg/seg.f
-f rtl/jobq/jobq.f
-f rtl/ingress/ingress.f
-f rtl/rr/rr.f
-f rtl/dispatch/dispatch.f
-f rtl/harq/harq.f
-f rtl/engine/engine.f
-f rtl/out/out.f
-f rtl/dl/dl.f
-f rtl/uci/uci.f
rtl/top/wz_top.sv

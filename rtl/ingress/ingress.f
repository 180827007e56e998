rtl/ingress/wz_ingress_pkg.sv
rtl/ingress/wz_ingress_gold.sv
rtl/ingress/wz_ingress_pack.sv
rtl/ingress/wz_ingress_stats.sv
rtl/ingress/wz_ingress_skid.sv
rtl/ingress/wz_ingress_snap.sv
rtl/ingress/wz_ingress_cancel.sv
rtl/ingress/wz_ingress_police.sv
rtl/ingress/wz_ingress.sv

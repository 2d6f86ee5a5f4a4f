-f rtl/common_rtl.f
-f rtl/ingress/ingress.f
-f rtl/fabric/fabric.f
-f rtl/egress/egress.f
-f rtl/reg/reg.f
rtl/top/bvx_top.sv

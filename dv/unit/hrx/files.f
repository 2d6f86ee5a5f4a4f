rtl/ingress/bvx_hrx.sv
rtl/ingress/bvx_hrx_checker.sv
dv/unit/hrx/tb_hrx.sv

rtl/common/bvx_fifo_checker.sv
rtl/common/bvx_handshake_checker.sv
rtl/common/bvx_ram_1p_checker.sv
rtl/common/bvx_ram_1r1w_checker.sv
-f rtl/ingress/ingress_checkers.f
-f rtl/fabric/fabric_checkers.f
-f rtl/egress/egress_checkers.f
-f rtl/reg/reg_checkers.f

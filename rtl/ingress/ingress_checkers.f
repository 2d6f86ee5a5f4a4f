rtl/ingress/bvx_vca_checker.sv

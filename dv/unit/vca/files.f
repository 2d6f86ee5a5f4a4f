rtl/ingress/bvx_vca_table.sv
rtl/ingress/bvx_vca_pending.sv
rtl/ingress/bvx_vca.sv
rtl/ingress/bvx_vca_table_checker.sv
rtl/ingress/bvx_vca_checker.sv
dv/unit/vca/tb_vca.sv

rtl/ingress/bvx_hrx.sv
rtl/ingress/bvx_ibm.sv
rtl/ingress/bvx_vca_table.sv
rtl/ingress/bvx_vca_pending.sv
rtl/ingress/bvx_vca.sv
rtl/ingress/bvx_dsp.sv

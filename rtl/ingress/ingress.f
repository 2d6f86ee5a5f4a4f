rtl/ingress/bvx_hrx.sv
rtl/ingress/bvx_ibm.sv
rtl/ingress/bvx_vca.sv
rtl/ingress/bvx_dsp.sv

rtl/ingress/bvx_ibm_pkg.sv
rtl/ingress/bvx_dsp_class.sv
rtl/ingress/bvx_dsp_ready.sv
rtl/ingress/bvx_dsp_spray.sv
rtl/ingress/bvx_dsp_flush.sv
rtl/ingress/bvx_dsp_ctl.sv
rtl/ingress/bvx_dsp.sv
rtl/ingress/bvx_dsp_checker.sv
rtl/ingress/bvx_dsp_ready_checker.sv
dv/unit/dsp/tb_dsp.sv

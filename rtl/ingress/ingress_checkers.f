rtl/ingress/bvx_hrx_checker.sv
rtl/ingress/bvx_ibm_checker.sv
rtl/ingress/bvx_ibm_dequeue_checker.sv
rtl/ingress/bvx_vca_table_checker.sv
rtl/ingress/bvx_vca_checker.sv
rtl/ingress/bvx_dsp_checker.sv
rtl/ingress/bvx_dsp_ready_checker.sv

rtl/ingress/bvx_hrx.sv
rtl/ingress/bvx_ibm_pkg.sv
rtl/ingress/bvx_ibm_chain.sv
rtl/ingress/bvx_ibm_alloc.sv
rtl/ingress/bvx_ibm_cells.sv
rtl/ingress/bvx_ibm_discard.sv
rtl/ingress/bvx_ibm_enqueue.sv
rtl/ingress/bvx_ibm_dequeue.sv
rtl/ingress/bvx_ibm.sv
rtl/ingress/bvx_vca_table.sv
rtl/ingress/bvx_vca_pending.sv
rtl/ingress/bvx_vca.sv
rtl/ingress/bvx_dsp_class.sv
rtl/ingress/bvx_dsp_ready.sv
rtl/ingress/bvx_dsp_spray.sv
rtl/ingress/bvx_dsp_flush.sv
rtl/ingress/bvx_dsp_ctl.sv
rtl/ingress/bvx_dsp.sv

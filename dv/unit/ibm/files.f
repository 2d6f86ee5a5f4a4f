rtl/ingress/bvx_ibm_pkg.sv
rtl/ingress/bvx_ibm_chain.sv
rtl/ingress/bvx_ibm_alloc.sv
rtl/ingress/bvx_ibm_cells.sv
rtl/ingress/bvx_ibm_discard.sv
rtl/ingress/bvx_ibm_enqueue.sv
rtl/ingress/bvx_ibm_dequeue.sv
rtl/ingress/bvx_ibm.sv
rtl/ingress/bvx_ibm_checker.sv
rtl/ingress/bvx_ibm_dequeue_checker.sv
dv/unit/ibm/tb_ibm.sv

rtl/egress/bvx_eoq_pkg.sv
rtl/egress/bvx_eoq_alloc.sv
rtl/egress/bvx_eoq_buffer.sv
rtl/egress/bvx_eoq_links.sv
rtl/egress/bvx_eoq_release.sv
rtl/egress/bvx_eoq_replicate.sv
rtl/egress/bvx_eoq_queues.sv
rtl/egress/bvx_eoq.sv
rtl/egress/bvx_eps_class_select.sv
rtl/egress/bvx_eps_lane_arbiter.sv
rtl/egress/bvx_eps_port.sv
rtl/egress/bvx_eps.sv
rtl/egress/bvx_eoq_checker.sv
rtl/egress/bvx_eoq_alloc_checker.sv
rtl/egress/bvx_eoq_links_checker.sv
rtl/egress/bvx_eps_checker.sv
rtl/egress/bvx_eps_port_checker.sv
dv/unit/eoq/tb_eoq.sv

rtl/egress/bvx_eoq_checker.sv
rtl/egress/bvx_eoq_alloc_checker.sv
rtl/egress/bvx_eoq_links_checker.sv
rtl/egress/bvx_eps_checker.sv
rtl/egress/bvx_eps_port_checker.sv
rtl/egress/bvx_ecs_checker.sv
rtl/egress/bvx_ecs_shaper_checker.sv
rtl/egress/bvx_ero_checker.sv

rtl/egress/bvx_eoq_pkg.sv
rtl/egress/bvx_eoq_alloc.sv
rtl/egress/bvx_eoq_buffer.sv
rtl/egress/bvx_eoq_links.sv
rtl/egress/bvx_eoq_release.sv
rtl/egress/bvx_eoq_replicate.sv
rtl/egress/bvx_eoq_queues.sv
rtl/egress/bvx_eoq.sv
rtl/egress/bvx_ero_pkg.sv
rtl/egress/bvx_ero_context.sv
rtl/egress/bvx_ero_arrival.sv
rtl/egress/bvx_ero_release.sv
rtl/egress/bvx_ero_search.sv
rtl/egress/bvx_ero_output.sv
rtl/egress/bvx_ero_reasm.sv
rtl/egress/bvx_ero_skip.sv
rtl/egress/bvx_ero_stats.sv
rtl/egress/bvx_ero_restart.sv
rtl/egress/bvx_ero_done.sv
rtl/egress/bvx_ero_banks.sv
rtl/egress/bvx_ero_table.sv
rtl/egress/bvx_ero.sv
rtl/egress/bvx_ecs_pkg.sv
rtl/egress/bvx_ecs_arrivals.sv
rtl/egress/bvx_ecs_flows.sv
rtl/egress/bvx_ecs_reserve.sv
rtl/egress/bvx_ecs_sched.sv
rtl/egress/bvx_ecs_shaper.sv
rtl/egress/bvx_ecs.sv
rtl/egress/bvx_eps_class_select.sv
rtl/egress/bvx_eps_lane_arbiter.sv
rtl/egress/bvx_eps_port.sv
rtl/egress/bvx_eps.sv

rtl/egress/bvx_ecs_pkg.sv
rtl/egress/bvx_ecs_arrivals.sv
rtl/egress/bvx_ecs_flows.sv
rtl/egress/bvx_ecs_reserve.sv
rtl/egress/bvx_ecs_sched.sv
rtl/egress/bvx_ecs_shaper.sv
rtl/egress/bvx_ecs.sv
rtl/egress/bvx_ecs_checker.sv
rtl/egress/bvx_ecs_shaper_checker.sv
+incdir+dv/unit/ecs
dv/unit/ecs/tb_ecs.sv

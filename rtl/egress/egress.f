rtl/egress/bvx_eoq.sv
rtl/egress/bvx_ero.sv
rtl/egress/bvx_ecs.sv
rtl/egress/bvx_eps.sv

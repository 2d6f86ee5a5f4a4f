rtl/egress/bvx_ecs_pkg.sv
rtl/reg/bvx_reg_groups.sv
rtl/reg/bvx_reg_stats.sv
rtl/reg/bvx_reg.sv
rtl/reg/bvx_reg_checker.sv
dv/unit/reg/tb_reg.sv

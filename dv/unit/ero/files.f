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
+incdir+dv/unit/ero
dv/unit/ero/ero_reference_pkg.sv
dv/unit/ero/tb_ero.sv
rtl/egress/bvx_ero_checker.sv

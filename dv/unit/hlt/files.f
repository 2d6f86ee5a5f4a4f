rtl/fabric/bvx_hlt.sv
rtl/fabric/bvx_mc_pause.sv
rtl/fabric/bvx_msg_merge.sv
rtl/fabric/bvx_hlt_checker.sv
rtl/fabric/bvx_msg_merge_checker.sv
dv/unit/hlt/tb_hlt.sv

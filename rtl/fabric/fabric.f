rtl/fabric/bvx_lnk.sv
rtl/fabric/bvx_msg_merge.sv
rtl/fabric/bvx_hlt.sv

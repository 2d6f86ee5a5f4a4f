rtl/fabric/bvx_crc32_beat.sv
rtl/fabric/bvx_hec_beat.sv
rtl/fabric/bvx_lnk_pack.sv
rtl/fabric/bvx_lnk_tx.sv
rtl/fabric/bvx_lnk_rx.sv
rtl/fabric/bvx_lnk.sv
rtl/fabric/bvx_mc_pause.sv
rtl/fabric/bvx_msg_merge.sv
rtl/fabric/bvx_hlt.sv
rtl/fabric/bvx_rst.sv
rtl/fabric/bvx_mcp_home.sv
rtl/fabric/bvx_mcp_source.sv
rtl/fabric/bvx_mcp.sv

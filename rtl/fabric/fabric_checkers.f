rtl/fabric/bvx_lnk_pack_checker.sv
rtl/fabric/bvx_lnk_tx_checker.sv
rtl/fabric/bvx_lnk_rx_checker.sv
rtl/fabric/bvx_msg_merge_checker.sv
rtl/fabric/bvx_hlt_checker.sv
rtl/fabric/bvx_rst_checker.sv
rtl/fabric/bvx_mcp_home_checker.sv
rtl/fabric/bvx_mcp_source_checker.sv
rtl/fabric/bvx_mcp_checker.sv

rtl/fabric/bvx_mcp_home.sv
rtl/fabric/bvx_mcp_source.sv
rtl/fabric/bvx_mcp.sv
rtl/fabric/bvx_mcp_home_checker.sv
rtl/fabric/bvx_mcp_source_checker.sv
rtl/fabric/bvx_mcp_checker.sv
dv/unit/mcp/tb_mcp.sv

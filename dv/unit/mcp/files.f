rtl/fabric/bvx_mcp.sv
rtl/fabric/bvx_mcp_checker.sv
dv/unit/mcp/tb_mcp.sv

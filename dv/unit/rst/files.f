rtl/fabric/bvx_rst.sv
rtl/fabric/bvx_rst_checker.sv
dv/unit/rst/tb_rst.sv

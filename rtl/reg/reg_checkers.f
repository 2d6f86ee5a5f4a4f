rtl/reg/bvx_reg_checker.sv

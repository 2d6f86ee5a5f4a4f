rtl/reg/bvx_reg.sv

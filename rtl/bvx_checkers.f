rtl/common/bvx_fifo_checker.sv
rtl/common/bvx_handshake_checker.sv

rtl/fabric/bvx_lnk_pack_checker.sv
rtl/fabric/bvx_lnk_tx_checker.sv
rtl/fabric/bvx_lnk_rx_checker.sv

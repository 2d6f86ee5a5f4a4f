rtl/fabric/bvx_crc32_beat.sv
rtl/fabric/bvx_hec_beat.sv
rtl/fabric/bvx_lnk_pack.sv
rtl/fabric/bvx_lnk_tx.sv
rtl/fabric/bvx_lnk_rx.sv
rtl/fabric/bvx_lnk.sv
rtl/fabric/bvx_lnk_pack_checker.sv
rtl/fabric/bvx_lnk_tx_checker.sv
rtl/fabric/bvx_lnk_rx_checker.sv
dv/unit/lnk/tb_lnk.sv
dv/unit/lnk/lnk_ref.c

rtl/common/bvx_pkg.sv
rtl/common/bvx_hrx_ibm_if.sv
rtl/common/bvx_enqueue_if.sv
rtl/common/bvx_token_if.sv
rtl/common/bvx_service_if.sv
rtl/common/bvx_service_done_if.sv
rtl/common/bvx_icell_if.sv
rtl/common/bvx_msg_if.sv
rtl/common/bvx_link_tx_if.sv
rtl/common/bvx_link_rx_if.sv
rtl/common/bvx_link_health_if.sv
rtl/common/bvx_reach_if.sv
rtl/common/bvx_peer_reset_if.sv
rtl/common/bvx_flush_if.sv
rtl/common/bvx_topup_if.sv
rtl/common/bvx_permit_if.sv
rtl/common/bvx_mc_done_if.sv
rtl/common/bvx_ecell_if.sv
rtl/common/bvx_epacket_if.sv
rtl/common/bvx_egress_status_if.sv
rtl/common/bvx_eq_read_if.sv
rtl/common/bvx_table_if.sv
rtl/common/bvx_ram_1p.sv
rtl/common/bvx_regfile_1r1w.sv
rtl/common/bvx_ram_1r1w.sv
rtl/common/bvx_fifo.sv
rtl/common/bvx_rr_arbiter.sv
rtl/common/bvx_fifo_checker.sv
rtl/common/bvx_handshake_checker.sv
rtl/common/bvx_ram_1p_checker.sv
rtl/common/bvx_ram_1r1w_checker.sv

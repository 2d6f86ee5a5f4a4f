[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 15
cover: mode cover
cover: depth 20
timeout 1800

[engines]
smtbmc yices

[script]
read_slang bvx_pkg.sv bvx_enqueue_if.sv bvx_service_done_if.sv bvx_icell_if.sv bvx_token_if.sv bvx_topup_if.sv bvx_flush_if.sv bvx_peer_reset_if.sv bvx_msg_if.sv bvx_fifo.sv bvx_rr_arbiter.sv bvx_vca_pending.sv vca_table_model.sv bvx_vca.sv vca_balance.sv --top bvx_formal_vca_balance
setundef -undriven -anyseq
prep -top bvx_formal_vca_balance

[files]
vca_balance.sv
vca_table_model.sv
bvx_pkg.sv credit/bvx_pkg.sv
bvx_enqueue_if.sv
bvx_service_done_if.sv
bvx_icell_if.sv
bvx_token_if.sv
bvx_topup_if.sv
bvx_flush_if.sv
bvx_peer_reset_if.sv
bvx_msg_if.sv
bvx_fifo.sv
bvx_rr_arbiter.sv
bvx_vca_pending.sv
bvx_vca.sv

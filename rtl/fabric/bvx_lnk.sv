// Fabric link layer

module bvx_lnk
  import bvx_pkg::*;
#(
  parameter int unsigned LINK_INDEX = 0
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  output logic [LINK_W-1:0]    pcs_tx_data,
  output logic                 pcs_tx_valid,
  input  logic                 pcs_tx_ready,
  input  logic [LINK_W-1:0]    pcs_rx_data,
  input  logic                 pcs_rx_valid,
  input  logic                 pcs_block_lock,
  bvx_link_tx_if.link          tx,
  bvx_link_rx_if.link          rx,
  bvx_msg_if.source            msg_out,
  bvx_link_health_if.link      health,
  output lnk_events_t          events
);

  assign pcs_tx_data = '0;
  assign pcs_tx_valid = 1'b0;
  assign tx.cell_ready = 1'b0;
  assign tx.msg_ready = 1'b0;
  assign rx.cell_valid = 1'b0;
  assign rx.header = '0;
  assign rx.data = '0;
  assign msg_out.valid = 1'b0;
  assign msg_out.message = '0;
  assign health.block_lock = pcs_block_lock;
  assign health.reach_valid = 1'b0;
  assign health.reach_plane = '0;
  assign health.reach_adapters = '0;
  assign health.hec_error = 1'b0;
  assign health.crc_error = 1'b0;
  assign health.cell_good = 1'b0;
  assign health.tx_empty = 1'b1;
  assign health.peer_xoff = 1'b0;
  assign health.local_xoff = 1'b0;
  assign events = '0;

endmodule

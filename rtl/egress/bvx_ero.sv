// Egress reorder and reassembly

module bvx_ero
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  input  logic                 timer_hold,
  bvx_ecell_if.sink            cells,
  bvx_epacket_if.reassembly    packets,
  bvx_egress_status_if.reorder status,
  output ero_events_t          events
);

  assign cells.ready = 1'b0;
  assign packets.link_valid = 1'b0;
  assign packets.link_from = '0;
  assign packets.link_to = '0;
  assign packets.packet_valid = 1'b0;
  assign packets.packet = '0;
  assign packets.free_valid = 1'b0;
  assign packets.free_head = '0;
  assign packets.free_cells = '0;
  assign status.skip_valid = 1'b0;
  assign status.skip_source = '0;
  assign events = '0;

endmodule

// Egress shared-buffer output queues

module bvx_eoq
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  bvx_link_rx_if.admission     link_rx[NUM_LINKS],
  bvx_ecell_if.source          cells,
  bvx_epacket_if.queues        packets,
  bvx_egress_status_if.queues  status,
  bvx_eq_read_if.queues        host,
  output logic                 init_done,
  output eoq_events_t          events
);

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign link_rx[link].cell_ready = 1'b0;
  end
  assign cells.valid = 1'b0;
  assign cells.info = '0;
  assign packets.packet_ready = 1'b0;
  assign packets.free_ready = 1'b0;
  assign status.arrival_valid = 1'b0;
  assign status.arrival_flow = '0;
  assign status.arrival_bytes = '0;
  assign status.arrival_multicast = 1'b0;
  assign status.queue_slots = '0;
  assign status.total_slots = '0;
  assign status.admission_stall = 1'b0;
  assign host.nonempty = '0;
  assign host.packet_valid = 1'b0;
  assign host.packet = '0;
  assign host.next_data = '0;
  assign host.bank_data = '0;
  assign init_done = 1'b0;
  assign events = '0;

endmodule

// Ingress buffer manager

module bvx_ibm
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  bvx_hrx_ibm_if.ibm           host,
  bvx_enqueue_if.source        enqueue,
  bvx_service_if.sink          service,
  bvx_service_done_if.source   service_done,
  bvx_icell_if.source          cells,
  output logic [PAUSE_W-1:0]   pause_out,
  output logic                 init_done,
  output ibm_events_t          events
);

  assign host.ready = 1'b0;
  assign host.free_valid = 1'b0;
  assign host.free_slot = '0;
  assign enqueue.valid = 1'b0;
  assign enqueue.queue_id = '0;
  assign enqueue.bytes = '0;
  assign enqueue.cells = '0;
  assign service.ready = 1'b0;
  assign service_done.valid = 1'b0;
  assign service_done.queue_id = '0;
  assign service_done.bytes = '0;
  assign service_done.cells = '0;
  assign service_done.packets = '0;
  assign service_done.empty = 1'b0;
  assign cells.valid = 1'b0;
  assign cells.info = '0;
  assign cells.data = '0;
  assign pause_out = '0;
  assign init_done = 1'b0;
  assign events = '0;

endmodule

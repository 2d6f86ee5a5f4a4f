// Ingress dispatcher and sprayer

module bvx_dsp
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  bvx_token_if.sink            token,
  bvx_service_if.source        service,
  bvx_service_done_if.sink     service_done,
  bvx_icell_if.sink            cells,
  bvx_msg_if.sink              status_in,
  bvx_msg_if.sink              grant_in,
  bvx_reach_if.sprayer         reach,
  bvx_link_tx_if.sprayer       link_tx[NUM_LINKS],
  output dsp_events_t          events
);

  assign service.valid = 1'b0;
  assign service.queue_id = '0;
  assign service.budget = '0;
  assign service.max_packets = '0;
  assign cells.ready = 1'b0;
  assign status_in.ready = 1'b0;
  assign grant_in.ready = 1'b0;
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign link_tx[link].cell_valid = 1'b0;
    assign link_tx[link].header = '0;
    assign link_tx[link].data = '0;
    assign link_tx[link].msg_valid = 1'b0;
    assign link_tx[link].message = '0;
  end
  assign events = '0;

endmodule

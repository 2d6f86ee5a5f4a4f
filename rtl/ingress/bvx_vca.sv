// VOQ credit accounting

module bvx_vca
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  bvx_enqueue_if.sink          enqueue,
  bvx_service_done_if.sink     service_done,
  bvx_token_if.source          token,
  bvx_msg_if.sink              grant_in,
  bvx_msg_if.source            status_out,
  output vca_events_t          events
);

  assign token.valid = 1'b0;
  assign token.queue_id = '0;
  assign token.budget = '0;
  assign grant_in.ready = 1'b1;
  assign status_out.valid = 1'b0;
  assign status_out.message = '0;
  assign events = '0;

endmodule

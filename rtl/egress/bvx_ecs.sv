// Egress credit scheduler

module bvx_ecs
  import bvx_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  config_t               cfg,
  bvx_msg_if.sink               status_in,
  bvx_msg_if.source             grant_out,
  bvx_egress_status_if.scheduler status,
  input  logic [NUM_LINKS-1:0]  link_rx_busy,
  output ecs_events_t           events
);

  assign status_in.ready = 1'b1;
  assign grant_out.valid = 1'b0;
  assign grant_out.message = '0;
  assign events = '0;

endmodule

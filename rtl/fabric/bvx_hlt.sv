// Link and plane health monitor

module bvx_hlt
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  bvx_link_health_if.monitor   link[NUM_LINKS],
  bvx_reach_if.monitor         reach,
  output hlt_events_t          events
);

  for (genvar index = 0; index < NUM_LINKS; index++) begin : g_link
    assign link[index].up = 1'b0;
    assign link[index].flush = 1'b0;
  end
  assign reach.usable = '0;
  assign reach.adapters = '0;
  assign reach.multicast_usable = '0;
  assign reach.peer_xoff = '0;
  assign events = '0;

endmodule

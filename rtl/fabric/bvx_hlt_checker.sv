// Health monitor checker

module bvx_hlt_checker #(
  parameter int unsigned LINKS = 16
) (
  input logic             clk,
  input logic             rst_n,
  input logic [LINKS-1:0] up,
  input logic [LINKS-1:0] lock,
  input logic [LINKS-1:0] usable,
  input logic [LINKS-1:0] multicast_usable,
  input logic [LINKS-1:0] link_enable,
  input logic [LINKS-1:0] in_service,
  input logic [LINKS-1:0] went_down,
  input logic [LINKS-1:0] tx_empty,
  input logic [LINKS-1:0] drained
);

  // Every comparison with the last cycle waits for a cycle out of reset, because after a reset of
  // one edge $past still holds the values from before it

  // Usable links are up and enabled
  a_usable_up :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (usable & ~$past(up)) == '0);

  a_usable_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (usable & ~$past(link_enable)) == '0);

  a_multicast_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (multicast_usable & ~usable) == '0);

  // Lock loss removes a link in the next cycle
  a_down_on_lock_loss :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (up & ~$past(lock) & $past(up)) == '0);

  // Software removal waits for the transmit side
  a_drain_before_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> (~in_service & $past(in_service) & ~$past(went_down) & ~$past(tx_empty)) == '0);

  a_drained_not_usable :
  assert property (@(posedge clk) disable iff (!rst_n) (drained & usable) == '0);

endmodule

bind bvx_hlt bvx_hlt_checker #(
    .LINKS(bvx_pkg::NUM_LINKS)
) u_hlt_checker (
    .clk(clk),
    .rst_n(rst_n),
    .up(up),
    .lock(lock),
    .usable(reach.usable),
    .multicast_usable(reach.multicast_usable),
    .link_enable(cfg.link_enable),
    .in_service(in_service),
    .went_down(went_down),
    .tx_empty(tx_empty),
    .drained(status.drained)
);

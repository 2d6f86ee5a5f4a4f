// Port context checker

module bvx_eps_port_checker
  import bvx_pkg::*;
#(
  parameter int unsigned SLOT_COUNT_W = 3
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    start,
  input logic                    fetch_request,
  input logic                    fetch_grant,
  input logic [             1:0] known_index,
  input logic [SLOT_COUNT_W-1:0] slot_count
);

  // A link read addresses a slot that the context still holds, since a freed slot can be refilled and relinked
  a_fetch_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_request && fetch_grant && !start |-> 32'(slot_count) > 32'(known_index));

endmodule

bind bvx_eps_port bvx_eps_port_checker #(
  .SLOT_COUNT_W(SLOT_COUNT_W)
) u_port_checker (
  .clk(clk),
  .rst_n(rst_n),
  .start(start),
  .fetch_request(fetch_request),
  .fetch_grant(fetch_grant),
  .known_index(known_index),
  .slot_count(slot_count)
);

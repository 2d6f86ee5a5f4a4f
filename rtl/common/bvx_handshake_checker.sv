// Valid and ready handshake checker

module bvx_handshake_checker #(
  parameter int unsigned WIDTH = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             valid,
  input logic             ready,
  input logic [WIDTH-1:0] payload
);

  // Offer held until taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);

  // Payload stable while waiting
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload));

  // No unknown control
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));

endmodule

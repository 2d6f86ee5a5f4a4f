// Received control message merge

module bvx_msg_merge
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  bvx_msg_if.sink              link_msg[NUM_LINKS],
  bvx_msg_if.source            grant_out,
  bvx_msg_if.source            status_out,
  output logic                 dropped
);

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign link_msg[link].ready = 1'b1;
  end
  assign grant_out.valid = 1'b0;
  assign grant_out.message = '0;
  assign status_out.valid = 1'b0;
  assign status_out.message = '0;
  assign dropped = 1'b0;

endmodule

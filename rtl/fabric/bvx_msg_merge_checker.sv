// Message merge checker

module bvx_msg_merge_checker #(
  parameter int unsigned WIDTH = 135
) (
  input logic             clk,
  input logic             rst_n,
  input logic             grant_valid,
  input logic             grant_ready,
  input logic [WIDTH-1:0] grant_message,
  input logic             status_valid,
  input logic             status_ready,
  input logic [WIDTH-1:0] status_message,
  input logic             permit_valid,
  input logic             permit_ready,
  input logic [WIDTH-1:0] permit_message,
  input logic [      3:0] grant_type,
  input logic [      3:0] status_type,
  input logic [      3:0] permit_type
);

  // Outputs held and stable until taken
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant_message
  ));

  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid && !status_ready |=> status_valid && $stable(
      status_message
  ));

  a_permit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      permit_valid && !permit_ready |=> permit_valid && $stable(
      permit_message
  ));

  // Each output carries only its own type
  a_grant_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> grant_type == 4'(bvx_pkg::MSG_GRANT));

  a_status_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid |-> status_type == 4'(bvx_pkg::MSG_FLOW_STATUS));

  a_permit_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      permit_valid |-> permit_type >= 4'(bvx_pkg::MSG_PERMIT_ASK) && permit_type <= 4'(bvx_pkg::MSG_PERMIT_FREE));

endmodule

bind bvx_msg_merge bvx_msg_merge_checker #(
    .WIDTH($bits(bvx_pkg::peer_message_t))
) u_msg_merge_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grant_valid(grant_out.valid),
    .grant_ready(grant_out.ready),
    .grant_message(grant_out.message),
    .status_valid(status_out.valid),
    .status_ready(status_out.ready),
    .status_message(status_out.message),
    .permit_valid(permit_out.valid),
    .permit_ready(permit_out.ready),
    .permit_message(permit_out.message),
    .grant_type(grant_out.message.message.msg_type),
    .status_type(status_out.message.message.msg_type),
    .permit_type(permit_out.message.message.msg_type)
);

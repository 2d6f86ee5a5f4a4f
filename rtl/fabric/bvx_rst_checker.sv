// Restart handshake checker

module bvx_rst_checker
  import bvx_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    enable,
  input logic [   NUM_LINKS-1:0] out_valid,
  input logic [   NUM_LINKS-1:0] out_ready,
  input logic [   NUM_LINKS-1:0] usable,
  input logic                    send,
  input logic [   ADAPTER_W-1:0] held_peer,
  input logic [NUM_ADAPTERS-1:0] busy,
  input logic [NUM_ADAPTERS-1:0] complete,
  input logic [NUM_ADAPTERS-1:0] open,
  input logic                    reset_active,
  input logic [   ADAPTER_W-1:0] reset_peer,
  input logic [           3:0]   request,
  input logic [           3:0]   done,
  input logic                    timeout,
  input logic [           3:0]   late
);

  // One link at a time, and only one that takes the message
  a_one_link :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(out_valid));

  a_link_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid & ~out_ready) == '0);

  a_link_usable :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid & ~usable) == '0);

  // Nothing leaves toward a peer whose reset is pending or running
  a_no_message_to_busy_peer :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> !busy[held_peer]);

  // Open only with a complete handshake and no reset, or with the handshake off
  a_open_complete :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> (open & ~(complete & ~busy)) == '0);

  a_open_off :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> open == '1);

  // Each request holds its peer until that unit reports done or the reset times out, then falls
  for (genvar unit_index = 0; unit_index < 4; unit_index++) begin : g_unit
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        request[unit_index] && !done[unit_index] && !timeout |=> request[unit_index] && $stable(reset_peer));

    a_request_timeout :
    assert property (@(posedge clk) disable iff (!rst_n)
        request[unit_index] && !done[unit_index] && timeout |=> !request[unit_index] && late[unit_index]);

    a_no_request_late :
    assert property (@(posedge clk) disable iff (!rst_n) late[unit_index] |-> !request[unit_index]);

    a_request_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        request[unit_index] && done[unit_index] |=> !request[unit_index]);

    a_request_active :
    assert property (@(posedge clk) disable iff (!rst_n) request[unit_index] |-> reset_active);
  end

  // A reset ends only after every unit has reported done, or at its time limit
  a_reset_runs_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_active && ((request & ~done) != '0) && !timeout |=> reset_active);

  a_timeout_ends_reset :
  assert property (@(posedge clk) disable iff (!rst_n) timeout |-> reset_active ##1 !reset_active);

endmodule

bind bvx_rst bvx_rst_checker u_rst_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enable(cfg.restart_enable),
    .out_valid(out_valid_vector),
    .out_ready(out_ready_vector),
    .usable(reaching),
    .send(send),
    .held_peer(held_peer),
    .busy(busy),
    .complete(complete),
    .open(open),
    .reset_active(reset_active),
    .reset_peer(reset_peer),
    .request({peer_reset_ero.request, peer_reset_ecs.request, peer_reset_dsp.request, peer_reset_vca.request}),
    .done(unit_done),
    .timeout(reset_timeout),
    .late(late)
);

// Permit unit checker

module bvx_mcp_checker
  import bvx_pkg::*;
(
  input logic          clk,
  input logic          rst_n,
  input logic          done_push,
  input logic          done_room,
  input logic          done_unmatched,
  input logic          unmatched_event,
  input logic          out_valid,
  input logic          out_ready,
  input peer_message_t out_message
);

  // Done queue never overflows
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_push |-> done_room);

  // An unknown packet in a done message is counted
  a_unmatched_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_unmatched |=> unmatched_event);

  // Output held until taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_message));

endmodule

bind bvx_mcp bvx_mcp_checker u_mcp_checker (
    .clk(clk),
    .rst_n(rst_n),
    .done_push(done_push),
    .done_room(done_room),
    .done_unmatched(input_done && !done_matched),
    .unmatched_event(events.unmatched),
    .out_valid(message_out.valid),
    .out_ready(message_out.ready),
    .out_message(message_out.message)
);

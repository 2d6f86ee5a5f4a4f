// Control packing checker

module bvx_lnk_pack_checker #(
  parameter int unsigned MESSAGE_DEPTH = 16,
  parameter int unsigned MAX_MESSAGES = 8,
  localparam int unsigned POINTER_W = $clog2(MESSAGE_DEPTH),
  localparam int unsigned MESSAGE_COUNT_W = $clog2(MAX_MESSAGES + 1)
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       msg_valid,
  input logic                       msg_ready,
  input bvx_pkg::peer_message_t     message,
  input logic                       open,
  input logic [MESSAGE_COUNT_W-1:0] open_count,
  input logic                       close_cell,
  input logic                       cell_in_ready,
  input logic [        POINTER_W:0] stored
);

  // Message offer held and stable until taken
  a_msg_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> msg_valid);

  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> $stable(
      message
  ));

  // An open cell holds one to seven messages
  a_open_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> open_count != '0 && open_count < MESSAGE_COUNT_W'(MAX_MESSAGES));

  // A closing cell always finds descriptor room
  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n) close_cell |-> cell_in_ready);

  // Message store within its depth
  a_store_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= (POINTER_W + 1)'(MESSAGE_DEPTH));

endmodule

bind bvx_lnk_pack bvx_lnk_pack_checker #(
    .MESSAGE_DEPTH(MESSAGE_DEPTH),
    .MAX_MESSAGES (bvx_pkg::MAX_CTL_MESSAGES)
) u_lnk_pack_checker (
    .clk(clk),
    .rst_n(rst_n),
    .msg_valid(msg_valid),
    .msg_ready(msg_ready),
    .message(message),
    .open(open),
    .open_count(open_count),
    .close_cell(close_cell),
    .cell_in_ready(cell_in_ready),
    .stored(stored)
);

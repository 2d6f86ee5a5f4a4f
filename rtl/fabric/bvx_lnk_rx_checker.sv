// Link receive checker

module bvx_lnk_rx_checker #(
  parameter int unsigned RX_CELLS = 64,
  parameter int unsigned MESSAGE_DEPTH = 16,
  localparam int unsigned SLOT_ID_W = $clog2(RX_CELLS),
  localparam int unsigned MESSAGE_ID_W = $clog2(MESSAGE_DEPTH)
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  cell_valid,
  input logic                  cell_ready,
  input logic [         127:0] cell_header,
  input logic [        2047:0] cell_data,
  input logic                  msg_valid,
  input logic                  msg_ready,
  input bvx_pkg::peer_message_t msg,
  input logic                  overflow,
  input logic [   SLOT_ID_W:0] pending,
  input logic [   SLOT_ID_W:0] pointer_distance,
  input logic [MESSAGE_ID_W:0] staged_messages,
  input logic [MESSAGE_ID_W:0] committed_messages,
  input logic                  local_xoff,
  input logic                  peer_xoff
);

  // Cell offer held and stable until taken
  a_cell_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && !cell_ready |=> cell_valid);

  a_cell_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && !cell_ready |=> $stable(
      cell_header
  ) && $stable(
      cell_data
  ));

  // Message offer held and stable until taken
  a_msg_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> msg_valid);

  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> $stable(msg));

  // A plane that honors xoff never finds the buffer full
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  // Occupancy within the buffers
  a_cell_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= (SLOT_ID_W + 1)'(RX_CELLS));

  // The kept count agrees with the buffer pointers
  a_pending_count :
  assert property (@(posedge clk) disable iff (!rst_n) pending == pointer_distance);

  a_message_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      staged_messages <= (MESSAGE_ID_W + 1)'(MESSAGE_DEPTH) && committed_messages <= staged_messages);

  // Control outputs known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cell_valid, msg_valid, local_xoff, peer_xoff}
  ));

endmodule

bind bvx_lnk_rx bvx_lnk_rx_checker #(
    .RX_CELLS(RX_CELLS),
    .MESSAGE_DEPTH(MESSAGE_DEPTH)
) u_lnk_rx_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cell_valid(cell_valid),
    .cell_ready(cell_ready),
    .cell_header(cell_header),
    .cell_data(cell_data),
    .msg_valid(msg_valid),
    .msg_ready(msg_ready),
    .msg(msg),
    .overflow(at_trailer && trailer_good && (take == TAKE_OVERFLOW)),
    .pending(pending),
    .pointer_distance(commit_pointer - head_pointer),
    .staged_messages(stage_pointer - message_head),
    .committed_messages(message_commit - message_head),
    .local_xoff(local_xoff),
    .peer_xoff(peer_xoff)
);

// Control message spraying

module bvx_dsp_ctl
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  bvx_msg_if.sink              status_in,
  bvx_msg_if.sink              grant_in,
  bvx_reach_if.sprayer         reach,
  input  logic [NUM_LINKS-1:0] msg_ready,
  output logic [NUM_LINKS-1:0] msg_valid,
  output peer_message_t        message,
  output logic                 message_sent,
  output logic                 message_dropped
);

  localparam int unsigned INPUT_DEPTH = 2;

  peer_message_t        status_head;
  peer_message_t        grant_head;
  logic                 status_valid;
  logic                 grant_valid;
  logic [1:0]           source_request;
  logic                 source_index;
  logic                 source_found;
  logic                 take;
  logic                 held_valid;
  logic [NUM_LINKS-1:0] reaching;
  logic [NUM_LINKS-1:0] eligible;
  logic [NUM_LINKS-1:0] pick;
  logic                 pick_found;
  logic                 send;
  logic                 drop;

  // Only the index form of the source grant and the one-hot form of the link grant are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]           source_grant;
  logic [LINK_ID_W-1:0] pick_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer each input
  bvx_fifo #(
    .DEPTH(INPUT_DEPTH),
    .WIDTH($bits(peer_message_t))
  ) u_status (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(status_in.valid),
    .in_ready(status_in.ready),
    .in_data(status_in.message),
    .out_valid(status_valid),
    .out_ready(take && source_index == 1'b0),
    .out_data(status_head),
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  bvx_fifo #(
    .DEPTH(INPUT_DEPTH),
    .WIDTH($bits(peer_message_t))
  ) u_grant (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(grant_in.valid),
    .in_ready(grant_in.ready),
    .in_data(grant_in.message),
    .out_valid(grant_valid),
    .out_ready(take && source_index == 1'b1),
    .out_data(grant_head),
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Alternate between flow status and grants
  assign source_request = {grant_valid, status_valid};

  bvx_rr_arbiter #(
    .N(2)
  ) u_source_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(source_request),
    .advance(take),
    .grant(source_grant),
    .grant_index(source_index),
    .grant_valid(source_found)
  );

  assign take = source_found && (!held_valid || send || drop);

  always_ff @(posedge clk) begin
    if (!rst_n) held_valid <= 1'b0;
    else if (take) held_valid <= 1'b1;
    else if (send || drop) held_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (take) message <= source_index ? grant_head : status_head;
  end

  // Choose a usable link that reaches the peer and has room
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_reach
    assign reaching[link] = reach.usable[link] && reach.adapters[link][message.peer];
  end

  assign eligible = reaching & msg_ready & {NUM_LINKS{cfg.run}};

  bvx_rr_arbiter #(
    .N(NUM_LINKS)
  ) u_link_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(eligible),
    .advance(send),
    .grant(pick),
    .grant_index(pick_index),
    .grant_valid(pick_found)
  );

  // Drop a message that no link reaches, since a later message repairs it and holding it would block others
  assign send            = held_valid && pick_found;
  assign drop            = held_valid && (reaching == '0) && cfg.run;
  assign msg_valid       = send ? pick : '0;
  assign message_sent    = send;
  assign message_dropped = drop;

endmodule

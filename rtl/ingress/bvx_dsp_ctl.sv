// Control message spraying

module bvx_dsp_ctl
  import bvx_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  config_t                              cfg,
  input  logic          [NUM_ADAPTERS-1:0]     peer_open,
  bvx_msg_if.sink                              status_in,
  bvx_msg_if.sink                              grant_in,
  bvx_msg_if.sink                              permit_in,
  bvx_reach_if.sprayer                         reach,
  input  logic          [NUM_LINKS-1:0]        msg_ready,
  output logic          [NUM_LINKS-1:0]        msg_valid,
  output peer_message_t [NUM_LINKS-1:0]        message,
  output logic          [            1:0]      message_sent,
  output logic          [            2:0]      message_dropped
);

  // Flow status takes lane 0, grants lane 1 and permit messages lane 2. Lanes 1 and 2 share one
  // send a cycle, so at most two messages leave per cycle.
  localparam int unsigned LANES = 3;
  localparam int unsigned INPUT_DEPTH = 2;

  logic          [LANES-1:0]                in_valid;
  logic          [LANES-1:0]                in_ready;
  peer_message_t [LANES-1:0]                in_message;
  logic          [LANES-1:0]                head_valid;
  peer_message_t [LANES-1:0]                head;
  logic          [LANES-1:0]                take;
  logic          [LANES-1:0]                held_valid;
  peer_message_t [LANES-1:0]                held;
  logic          [LANES-1:0][NUM_LINKS-1:0] reaching;
  logic          [LANES-1:0][NUM_LINKS-1:0] eligible;
  logic          [LANES-1:0][NUM_LINKS-1:0] pick;
  logic          [LANES-1:0]                pick_found;
  logic          [LANES-1:0]                send;
  logic          [LANES-1:0]                drop;
  logic                                     grant_open;
  logic                                     grant_wants;
  logic                                     permit_wants;
  logic                                     permit_turn;
  logic          [                    19:0] permit_wait;

  // Only the one-hot form of each link grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [LANES-1:0][LINK_ID_W-1:0] pick_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_valid        = {permit_in.valid, grant_in.valid, status_in.valid};
  assign in_message      = {permit_in.message, grant_in.message, status_in.message};
  assign status_in.ready = in_ready[0];
  assign grant_in.ready  = in_ready[1];
  assign permit_in.ready = in_ready[2];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Buffer the input
    bvx_fifo #(
      .DEPTH(INPUT_DEPTH),
      .WIDTH($bits(peer_message_t))
    ) u_input (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[lane]),
      .in_ready(in_ready[lane]),
      .in_data(in_message[lane]),
      .out_valid(head_valid[lane]),
      .out_ready(take[lane]),
      .out_data(head[lane]),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
    );

    // Hold one message while its link is chosen
    assign take[lane] = head_valid[lane] && (!held_valid[lane] || send[lane] || drop[lane]);

    always_ff @(posedge clk) begin
      if (!rst_n) held_valid[lane] <= 1'b0;
      else if (take[lane]) held_valid[lane] <= 1'b1;
      else if (send[lane] || drop[lane]) held_valid[lane] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (take[lane]) held[lane] <= head[lane];
    end

    for (genvar link = 0; link < NUM_LINKS; link++) begin : g_reach
      assign reaching[lane][link] = reach.usable[link] && reach.adapters[link][held[lane].peer];
    end
  end

  // Time an unreachable permit message, which waits on its own lane so no grant waits behind it.
  // At bring-up a peer can ask before the reachability of any link holds it.
  always_ff @(posedge clk) begin
    if (!rst_n || take[2]) permit_wait <= '0;
    else if (held_valid[2] && (permit_wait != '1)) permit_wait <= permit_wait + 1'b1;
  end

  // Choose a usable link that reaches the peer and has room, grants and permits avoiding the link of
  // the flow status
  assign eligible[0] = reaching[0] & msg_ready & {NUM_LINKS{cfg.run}};
  assign eligible[1] = reaching[1] & msg_ready & {NUM_LINKS{cfg.run}} & ~(send[0] ? pick[0] : '0);
  assign eligible[2] = reaching[2] & msg_ready & {NUM_LINKS{cfg.run}} & ~(send[0] ? pick[0] : '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pick
    bvx_rr_arbiter #(
      .N(NUM_LINKS)
    ) u_link_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible[lane]),
      .advance(send[lane]),
      .grant(pick[lane]),
      .grant_index(pick_index[lane]),
      .grant_valid(pick_found[lane])
    );
  end

  // Check the grant's peer in the cycle it enters the link, which stamps it with the record of that
  // cycle. A grant offered before the peer's record changed would otherwise leave under the new epoch.
  assign grant_open = peer_open[held[1].peer];

  // Let grants and permit messages take turns on their shared send while both can go
  assign grant_wants  = held_valid[1] && grant_open && pick_found[1];
  assign permit_wants = held_valid[2] && pick_found[2];
  assign send[0]      = held_valid[0] && pick_found[0];
  assign send[1]      = grant_wants && (!permit_wants || !permit_turn);
  assign send[2]      = permit_wants && (!grant_wants || permit_turn);

  always_ff @(posedge clk) begin
    if (!rst_n) permit_turn <= 1'b0;
    else if (grant_wants && permit_wants) permit_turn <= !permit_turn;
  end

  // Drop a message that no link reaches, since a later message repairs a grant or flow status and
  // holding it would block others. A permit message is dropped after DSP_HOLD_DOWN. A grant to a
  // peer that is not open is dropped too, because the peer reset that runs before the peer opens
  // clears the flow it was charged to.
  assign drop[0] = held_valid[0] && (reaching[0] == '0) && cfg.run;
  assign drop[1] = held_valid[1] && ((reaching[1] == '0) || !grant_open) && cfg.run;
  assign drop[2] = held_valid[2] && (reaching[2] == '0) && cfg.run && (permit_wait >= cfg.dsp_hold_down);

  // Steer each lane's message to its link
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign msg_valid[link] = (send[0] && pick[0][link]) || (send[1] && pick[1][link]) || (send[2] && pick[2][link]);
    assign message[link]   = (send[0] && pick[0][link]) ? held[0] : send[1] ? held[1] : held[2];
  end

  assign message_sent    = {send[1] || send[2], send[0]};
  assign message_dropped = drop;

endmodule

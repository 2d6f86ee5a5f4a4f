// Received control message merge

module bvx_msg_merge
  import bvx_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  config_t                cfg,
         bvx_msg_if.sink         link_msg   [NUM_LINKS],
  input  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] pause_received,
         bvx_msg_if.source       grant_out,
         bvx_msg_if.source       status_out,
         bvx_msg_if.source       restart_out,
         bvx_msg_if.source       permit_out,
  output logic [NUM_CLASSES-1:0] mc_stopped,
  output logic                   dropped
);

  localparam int unsigned LINK_ID_BITS = $clog2(NUM_LINKS);
  localparam int unsigned OUT_DEPTH = 2;

  logic          [   NUM_LINKS-1:0] grant_request;
  logic          [   NUM_LINKS-1:0] status_request;
  logic          [   NUM_LINKS-1:0] restart_request;
  logic          [   NUM_LINKS-1:0] permit_request;
  logic          [   NUM_LINKS-1:0] other_request;
  logic          [ NUM_CLASSES-1:0] pause_classes;
  logic          [            15:0] stop_left      [NUM_CLASSES];
  logic          [   NUM_LINKS-1:0] grant_winner;
  logic          [   NUM_LINKS-1:0] status_winner;
  logic          [   NUM_LINKS-1:0] restart_winner;
  logic          [   NUM_LINKS-1:0] permit_winner;
  logic          [   NUM_LINKS-1:0] other_winner;
  logic          [LINK_ID_BITS-1:0] grant_index;
  logic          [LINK_ID_BITS-1:0] status_index;
  logic          [LINK_ID_BITS-1:0] restart_index;
  logic                             restart_found;
  logic                             restart_room;
  logic                             restart_push;
  logic          [LINK_ID_BITS-1:0] permit_index;
  logic                             permit_found;
  logic                             permit_room;
  logic                             permit_push;
  logic                             grant_found;
  logic                             status_found;
  logic                             other_found;
  logic                             grant_room;
  logic                             status_room;
  logic                             grant_push;
  logic                             status_push;
  peer_message_t                    link_message   [NUM_LINKS];

  // Sort offers by message type
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign link_message[link] = link_msg[link].message;
    assign grant_request[link] = link_msg[link].valid
                                 && (link_msg[link].message.message.msg_type == MSG_GRANT);
    assign status_request[link] = link_msg[link].valid
                                  && (link_msg[link].message.message.msg_type == MSG_FLOW_STATUS);
    assign restart_request[link] = link_msg[link].valid && cfg.restart_enable
                                   && (link_msg[link].message.message.msg_type == MSG_RESTART);
    assign permit_request[link] = link_msg[link].valid && cfg.mc_permit_enable
                                  && (link_msg[link].message.message.msg_type >= MSG_PERMIT_ASK)
                                  && (link_msg[link].message.message.msg_type <= MSG_PERMIT_FREE);
    assign other_request[link] = link_msg[link].valid && !grant_request[link] && !status_request[link]
                                 && !restart_request[link] && !permit_request[link];
    assign link_msg[link].ready = (grant_winner[link] && grant_push)
                                  || (status_winner[link] && status_push)
                                  || (restart_winner[link] && restart_push)
                                  || (permit_winner[link] && permit_push) || other_winner[link];
  end

  // Take multicast pause from every link at once
  always_comb begin
    pause_classes = '0;
    for (int link = 0; link < NUM_LINKS; link++) pause_classes = pause_classes | pause_received[link];
  end

  // Stop a class until no pause has named it for the expiry time
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stop_left[class_index]  <= '0;
        mc_stopped[class_index] <= 1'b0;
      end else if (pause_classes[class_index]) begin
        stop_left[class_index]  <= cfg.lnk_pause_expiry;
        mc_stopped[class_index] <= (cfg.lnk_pause_expiry != '0);
      end else if (stop_left[class_index] != '0) begin
        stop_left[class_index]  <= stop_left[class_index] - 1'b1;
        mc_stopped[class_index] <= (stop_left[class_index] != 16'd1);
      end else begin
        mc_stopped[class_index] <= 1'b0;
      end
    end
  end

  // Grants, through a two-entry queue that breaks the ready path. Queue occupancy and the
  // index of a discarded message are not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  bvx_rr_arbiter #(
      .N(NUM_LINKS)
  ) u_grant_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(grant_request),
      .advance(grant_push),
      .grant(grant_winner),
      .grant_index(grant_index),
      .grant_valid(grant_found)
  );

  assign grant_push = grant_found && grant_room;

  bvx_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(peer_message_t))
  ) u_grant_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(grant_push),
      .in_ready(grant_room),
      .in_data(link_message[grant_index]),
      .out_valid(grant_out.valid),
      .out_ready(grant_out.ready),
      .out_data(grant_out.message),
      .count()
  );

  // Flow status
  bvx_rr_arbiter #(
      .N(NUM_LINKS)
  ) u_status_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(status_request),
      .advance(status_push),
      .grant(status_winner),
      .grant_index(status_index),
      .grant_valid(status_found)
  );

  assign status_push = status_found && status_room;

  bvx_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(peer_message_t))
  ) u_status_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(status_push),
      .in_ready(status_room),
      .in_data(link_message[status_index]),
      .out_valid(status_out.valid),
      .out_ready(status_out.ready),
      .out_data(status_out.message),
      .count()
  );

  // Restart messages, taken only while the handshake is enabled
  bvx_rr_arbiter #(
      .N(NUM_LINKS)
  ) u_restart_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(restart_request),
      .advance(restart_push),
      .grant(restart_winner),
      .grant_index(restart_index),
      .grant_valid(restart_found)
  );

  assign restart_push = restart_found && restart_room;

  bvx_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(peer_message_t))
  ) u_restart_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(restart_push),
      .in_ready(restart_room),
      .in_data(link_message[restart_index]),
      .out_valid(restart_out.valid),
      .out_ready(restart_out.ready),
      .out_data(restart_out.message),
      .count()
  );

  // Permit messages, taken only while permits are enabled
  bvx_rr_arbiter #(
      .N(NUM_LINKS)
  ) u_permit_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(permit_request),
      .advance(permit_push),
      .grant(permit_winner),
      .grant_index(permit_index),
      .grant_valid(permit_found)
  );

  assign permit_push = permit_found && permit_room;

  bvx_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(peer_message_t))
  ) u_permit_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(permit_push),
      .in_ready(permit_room),
      .in_data(link_message[permit_index]),
      .out_valid(permit_out.valid),
      .out_ready(permit_out.ready),
      .out_data(permit_out.message),
      .count()
  );

  // Discard other types one per cycle so that each is counted
  bvx_rr_arbiter #(
      .N(NUM_LINKS)
  ) u_other_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(other_request),
      .advance(other_found),
      .grant(other_winner),
      .grant_index(),
      .grant_valid(other_found)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign dropped = other_found;

endmodule

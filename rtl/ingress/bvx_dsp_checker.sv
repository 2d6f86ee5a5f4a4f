// Dispatcher and sprayer checker

// The checker reads a few fields of the wide header and message buses
/* verilator lint_off UNUSEDSIGNAL */
module bvx_dsp_checker
  import bvx_pkg::*;
(
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   token_valid,
  input logic [IQUEUE_W-1:0]                    token_queue,
  input logic                                   service_valid,
  input logic                                   service_ready,
  input logic [IQUEUE_W-1:0]                    service_queue,
  input logic [BALANCE_W-1:0]                   service_budget,
  input logic [7:0]                             service_max_packets,
  input logic                                   done_valid,
  input logic [IQUEUE_W-1:0]                    done_queue,
  input logic [BALANCE_W-1:0]                   done_bytes,
  input logic [ISLOT_W:0]                       done_cells,
  input logic [7:0]                             done_packets,
  input logic [NUM_LINKS-1:0]                   usable,
  input logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] adapters,
  input logic [NUM_ADAPTERS-1:0]                multicast_required,
  input logic                                   cell_discarded,
  input logic [NUM_ADAPTERS-1:0]                flushed,
  input logic [NUM_ADAPTERS-1:0]                peer_open,
  input logic                                   restart,
  input logic [ADAPTER_W-1:0]                   restart_adapter,
  input logic                                   restart_renumber,
  input logic [NUM_CLASSES-1:0][2:0]            front_count,
  input logic                                   groups_ready,
  input logic                                   groups_push,
  input logic [NUM_LINKS-1:0]                   peer_xoff,
  input logic [NUM_LINKS-1:0]                   cell_valid,
  input logic [NUM_LINKS-1:0]                   cell_ready,
  input cell_header_t                           header,
  input logic [NUM_LINKS-1:0]                   msg_valid,
  input logic [NUM_LINKS-1:0]                   msg_ready,
  input peer_message_t [NUM_LINKS-1:0]          message,
  input logic [2:0]                             message_dropped,
  input peer_message_t [2:0]                    held_message,
  input logic                                   request_push,
  input logic                                   request_in_ready,
  input logic [NUM_CLASSES-1:0]                 permit_classes,
  input logic [NUM_CLASSES-1:0]                 permit_available,
  input logic                                   permit_pop,
  input logic [CLASS_W-1:0]                     permit_pop_class,
  input logic                                   bind_valid,
  input logic [CLASS_W-1:0]                     bind_class,
  input logic [ADAPTER_W:0]                     bind_members,
  input logic [NUM_ADAPTERS-1:0]                bind_adapters
);

  logic [NUM_IQUEUES-1:0]             token_inside;
  logic [NUM_IQUEUES-1:0]             in_service;
  logic [7:0]                         requested_max[NUM_IQUEUES];
  logic [NUM_ADAPTERS-1:0][SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0]                   next_multicast_seq;
  logic                               in_packet;
  logic [SEQ_W-1:0]                   packet_seq;
  logic [CELL_INDEX_W-1:0]            next_index;
  logic                               cell_sent;
  logic                               cell_reaches;
  logic                               last_unicast;
  logic [ADAPTER_W-1:0]               last_adapter;
  logic [NUM_CLASSES-1:0]             permit_started;
  logic                               service_permit;
  logic [CLASS_W-1:0]                 service_class;
  logic                               done_permit;
  logic [CLASS_W-1:0]                 done_class;

  assign service_class  = service_queue[CLASS_W-1:0];
  assign service_permit = service_queue[IQUEUE_W-1] && permit_classes[service_class];
  assign done_class     = done_queue[CLASS_W-1:0];
  assign done_permit    = done_queue[IQUEUE_W-1] && permit_classes[done_class];

  assign cell_sent = (cell_valid != '0);

  always_comb begin
    cell_reaches = 1'b1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (cell_valid[link]) begin
        if (header.cell_type == CELL_MULTICAST) begin
          cell_reaches = usable[link] && ((multicast_required & ~adapters[link]) == '0);
        end
        else cell_reaches = usable[link] && adapters[link][header.dst_adapter];
      end
    end
  end

  // Follow tokens, services and cells from the ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_inside       <= '0;
      in_service         <= '0;
      next_seq           <= '0;
      next_multicast_seq <= '0;
      in_packet          <= 1'b0;
      packet_seq         <= '0;
      next_index         <= '0;
      last_unicast       <= 1'b0;
      last_adapter       <= '0;
      permit_started     <= '0;
    end else begin
      if (bind_valid) permit_started[bind_class] <= 1'b0;
      if (done_valid && done_permit && done_packets == '0) permit_started[done_class] <= 1'b0;
      if (service_valid && service_ready && service_permit) permit_started[service_class] <= 1'b1;
      if (done_valid) begin
        token_inside[done_queue] <= 1'b0;
        in_service[done_queue]   <= 1'b0;
      end
      if (token_valid) token_inside[token_queue] <= 1'b1;
      if (service_valid && service_ready) begin
        in_service[service_queue]    <= 1'b1;
        requested_max[service_queue] <= service_max_packets;
      end
      if (cell_sent || cell_discarded) begin
        if (header.cell_type == CELL_MULTICAST) next_multicast_seq <= header.seq + 1'b1;
        else next_seq[header.dst_adapter] <= header.seq + 1'b1;
        in_packet  <= !header.last;
        packet_seq <= header.packet_seq;
        next_index <= header.cell_index + 1'b1;
        last_unicast <= (header.cell_type == CELL_UNICAST);
        last_adapter <= header.dst_adapter;
      end
      if (restart) next_seq[restart_adapter] <= '0;
      if (restart && in_packet && last_unicast && last_adapter == restart_adapter) packet_seq <= '0;
    end
  end

  // Only multicast cells and cells for a flushed destination are dropped, never beside a send
  a_discard_multicast :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_discarded |-> (header.cell_type == CELL_MULTICAST || flushed[header.dst_adapter]) && !cell_sent);

  // No unicast cell to a peer that is not open, and nothing leaves in the cycle of a peer reset
  a_cell_peer_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_sent && header.cell_type == CELL_UNICAST |-> peer_open[header.dst_adapter]);

  // No multicast cell while an adapter of its group is not open
  a_multicast_peer_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_sent && header.cell_type == CELL_MULTICAST |-> (multicast_required & ~peer_open) == '0);

  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> !cell_sent && !cell_discarded);

  // A unicast cell for the reset peer that waits in the output stage leaves with the first number
  a_restart_renumber :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_renumber |=> header.seq == '0 && header.packet_seq == '0);

  // Lookup answers never overflow their FIFO
  a_group_room :
  assert property (@(posedge clk) disable iff (!rst_n) groups_push |-> groups_ready);

  // One token per queue, served once at a time
  a_token_once :
  assert property (@(posedge clk) disable iff (!rst_n) token_valid |-> !token_inside[token_queue]);

  a_service_from_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      service_valid && service_ready |-> token_inside[service_queue] && !in_service[service_queue]);

  a_done_after_service :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> in_service[done_queue]);

  a_done_within_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> (requested_max[done_queue] == '0 || done_packets <= requested_max[done_queue])
                   && 32'(done_cells) >= 32'(done_packets)
                   && ((done_packets == '0) == (done_bytes == '0)));

  // No packet bound only for a queue served alone, which is never a permit class
  a_service_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      service_valid && service_max_packets == '0 |-> !service_permit);

  // A lossless multicast packet starts only on an available permit, one at a time per class, and
  // each started packet binds once
  a_permit_pop_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      permit_pop && permit_classes[permit_pop_class] |-> permit_available[permit_pop_class]);

  a_permit_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      service_valid && service_permit |-> service_max_packets == 8'd1);

  a_permit_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      service_valid && service_ready && service_permit |-> !permit_started[service_class]);

  a_permit_bind_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_valid |-> permit_started[bind_class] && 32'(bind_members) <= NUM_ADAPTERS);

  // The member set matches the member count
  a_permit_bind_adapters :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_valid |-> $countones(bind_adapters) == 32'(bind_members));

  bvx_handshake_checker #(
    .WIDTH(IQUEUE_W + BALANCE_W + 8)
  ) u_service_handshake (
    .clk(clk),
    .rst_n(rst_n),
    .valid(service_valid),
    .ready(service_ready),
    .payload({service_queue, service_budget, service_max_packets})
  );

  // Ready lists never overfill their flops
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_front
    a_front_bound :
    assert property (@(posedge clk) disable iff (!rst_n) front_count[class_index] <= 3'd4);
  end

  // Requests never find the buffer full
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) request_push |-> request_in_ready);

  // One cell per cycle, on a link that may take it
  a_cell_one_link :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cell_valid));

  a_cell_link_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (cell_valid & ~(cell_ready & ~peer_xoff)) == '0);

  a_cell_reaches :
  assert property (@(posedge clk) disable iff (!rst_n) cell_sent |-> cell_reaches);

  // Sequence numbers count up per destination and name the first cell of the packet
  a_cell_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_sent |-> header.seq == ((header.cell_type == CELL_MULTICAST) ? next_multicast_seq
                                                                         : next_seq[header.dst_adapter]));

  a_packet_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_sent && !in_packet |-> header.first && header.cell_index == '0 && header.packet_seq == header.seq);

  a_packet_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_sent && in_packet |-> !header.first && header.cell_index == next_index
                                 && header.packet_seq == packet_seq);

  // Messages go to links that reach their peer, and only unreachable ones are dropped
  a_message_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (msg_valid & ~msg_ready) == '0);

  // Grants and permit messages share one send, so at most two messages leave per cycle
  a_message_two :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(msg_valid) <= 2);

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_message
    a_message_reaches :
    assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid[link] |-> usable[link] && adapters[link][message[link].peer]);

    // No grant enters a link toward a peer that is not open
    a_grant_peer_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid[link] && message[link].message.msg_type == MSG_GRANT |-> peer_open[message[link].peer]);
  end

  // Flow status and permit messages are dropped only when unreachable, grants also toward a peer that
  // is not open
  for (genvar lane = 0; lane < 3; lane++) begin : g_drop
    if (lane == 1) begin : g_grant
      a_message_drop_unreachable :
      assert property (@(posedge clk) disable iff (!rst_n) message_dropped[lane] |->
        !peer_open[held_message[lane].peer]
        || (usable & reach_mask(adapters, held_message[lane].peer)) == '0);
    end else begin : g_other
      a_message_drop_unreachable :
      assert property (@(posedge clk) disable iff (!rst_n) message_dropped[lane] |-> (usable & reach_mask(
        adapters, held_message[lane].peer
      )) == '0);
    end
  end

  function automatic logic [NUM_LINKS-1:0] reach_mask(logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] bitmap,
                                                      logic [ADAPTER_W-1:0] adapter);
    for (int link = 0; link < NUM_LINKS; link++) reach_mask[link] = bitmap[link][adapter];
  endfunction

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind bvx_dsp bvx_dsp_checker u_dsp_checker (
  .clk(clk),
  .rst_n(rst_n),
  .token_valid(token.valid),
  .token_queue(token.queue_id),
  .service_valid(service.valid),
  .service_ready(service.ready),
  .service_queue(service.queue_id),
  .service_budget(service.budget),
  .service_max_packets(service.max_packets),
  .done_valid(service_done.valid),
  .done_queue(service_done.queue_id),
  .done_bytes(service_done.bytes),
  .done_cells(service_done.cells),
  .done_packets(service_done.packets),
  .usable(reach.usable),
  .adapters(reach.adapters),
  .multicast_required(u_spray.out_required),
  .cell_discarded(u_spray.discard),
  .flushed(flushed),
  .peer_open(peer_reset.open),
  .restart(restart),
  .restart_adapter(peer_reset.adapter),
  .restart_renumber(u_spray.out_renumber),
  .front_count(u_ready.front_count),
  .groups_ready(u_spray.group_ready),
  .groups_push(u_spray.group_push),
  .peer_xoff(reach.peer_xoff),
  .cell_valid(cell_valid),
  .cell_ready(cell_ready),
  .header(header),
  .msg_valid(msg_valid),
  .msg_ready(msg_ready),
  .message(message),
  .message_dropped(message_dropped),
  .held_message(u_ctl.held),
  .request_push(u_ready.request_push),
  .request_in_ready(u_ready.request_in_ready),
  .permit_classes(permit_classes),
  .permit_available(permit.available),
  .permit_pop(u_ready.pop_multicast),
  .permit_pop_class(u_ready.multicast_index),
  .bind_valid(permit.bind_valid),
  .bind_class(permit.bind_class),
  .bind_members(permit.bind_members),
  .bind_adapters(permit.bind_adapters)
);

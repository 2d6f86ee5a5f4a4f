// Ingress dispatcher and sprayer

module bvx_dsp
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  input  logic [NUM_MCQS-1:0]  mc_pause,
  bvx_token_if.sink            token,
  bvx_service_if.source        service,
  bvx_service_done_if.sink     service_done,
  bvx_icell_if.sink            cells,
  bvx_msg_if.sink              status_in,
  bvx_msg_if.sink              grant_in,
  bvx_msg_if.sink              permit_in,
  bvx_reach_if.sprayer         reach,
  bvx_link_tx_if.sprayer       link_tx[NUM_LINKS],
  bvx_table_if.reader          mc_adapter_table,
  bvx_flush_if.detector        flush,
  bvx_peer_reset_if.unit       peer_reset,
  bvx_permit_if.dispatcher     permit,
  output dsp_events_t          events
);

  logic [NUM_LINKS-1:0] cell_ready;
  logic [NUM_LINKS-1:0] cell_valid;
  cell_header_t         header;
  logic [SLOT_W-1:0]    data;
  logic [NUM_LINKS-1:0] msg_ready;
  logic [NUM_LINKS-1:0] msg_valid;
  peer_message_t [NUM_LINKS-1:0] message;
  logic                 cell_sent;
  logic                 packet_sent;
  logic                 multicast_dropped;
  logic [1:0]           message_sent;
  logic [2:0]           message_dropped;
  logic [15:0]          messages_owed;
  logic [NUM_ADAPTERS-1:0] flushed;
  logic                    flush_event;
  logic                    restart;
  logic                    restart_done;
  logic [NUM_CLASSES-1:0]  permit_classes;

  // Lossless classes wait for permits to start multicast
  assign permit_classes = cfg.mc_permit_enable ? cfg.lossless : '0;

  // Service selection
  bvx_dsp_ready u_ready (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .mc_pause(mc_pause),
    .permit_classes(permit_classes),
    .permit_available(permit.available),
    .permit_bound(permit.bind_valid),
    .permit_bound_class(permit.bind_class),
    .permit_wanted(permit.wanted),
    .permit_pending(permit.pending),
    .cell_taken(cells.valid && cells.ready && cells.info.first),
    .cell_queue(cells.info.queue_id),
    .cell_packet_bytes(cells.info.packet_bytes),
    .token(token),
    .service(service),
    .service_done(service_done)
  );

  // Unreachable destinations
  bvx_dsp_flush u_flush (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .reachable(reach.reachable),
    .flush(flushed),
    .flush_event(flush_event)
  );

  assign flush.flush = flushed;

  // Reset the sequence toward a peer in one cycle and report it in the next
  assign restart         = peer_reset.request && !restart_done;
  assign peer_reset.done = restart_done;

  always_ff @(posedge clk) begin
    if (!rst_n) restart_done <= 1'b0;
    else restart_done <= restart;
  end

  // Data cells
  bvx_dsp_spray u_spray (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .cells(cells),
    .mc_adapter_table(mc_adapter_table),
    .reach(reach),
    .flushed(flushed),
    .peer_open(peer_reset.open),
    .restart(restart),
    .restart_adapter(peer_reset.adapter),
    .permit_classes(permit_classes),
    .bind_valid(permit.bind_valid),
    .bind_class(permit.bind_class),
    .bind_packet_seq(permit.bind_packet_seq),
    .bind_members(permit.bind_members),
    .bind_adapters(permit.bind_adapters),
    .permit_last_valid(permit.last_valid),
    .permit_last_class(permit.last_class),
    .permit_cut(permit.cut),
    .cell_ready(cell_ready),
    .cell_valid(cell_valid),
    .header(header),
    .data(data),
    .cell_sent(cell_sent),
    .packet_sent(packet_sent),
    .multicast_dropped(multicast_dropped)
  );

  // Control messages
  bvx_dsp_ctl u_ctl (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .peer_open(peer_reset.open),
    .status_in(status_in),
    .grant_in(grant_in),
    .permit_in(permit_in),
    .reach(reach),
    .msg_ready(msg_ready),
    .msg_valid(msg_valid),
    .message(message),
    .message_sent(message_sent),
    .message_dropped(message_dropped)
  );

  // Fan out to the links
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign cell_ready[link]        = link_tx[link].cell_ready;
    assign link_tx[link].cell_valid = cell_valid[link];
    assign link_tx[link].header     = header;
    assign link_tx[link].data       = data;
    assign msg_ready[link]         = link_tx[link].msg_ready;
    assign link_tx[link].msg_valid  = msg_valid[link];
    assign link_tx[link].message    = message[link];
  end

  // Count two messages in one cycle as two pulses, the second one later. The event is one bit wide, so
  // a surplus beyond the owed count is lost, which takes two messages a cycle for tens of thousands
  // of cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events        <= '0;
      messages_owed <= '0;
    end else begin
      events.cell_out    <= cell_sent;
      events.flush       <= flush_event;
      events.mc_dropped  <= multicast_dropped;
      events.packet_out  <= packet_sent;
      events.message_out <= (message_sent != '0) || (messages_owed != '0);
      if (message_sent == 2'b11 && messages_owed != '1) messages_owed <= messages_owed + 1'b1;
      else if (message_sent == 2'b00 && messages_owed != '0) messages_owed <= messages_owed - 1'b1;
    end
  end

endmodule

// Beaverton-XBAR top level

module bvx_top
  import bvx_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Host receive
  input  logic                                 hrx_tvalid,
  output logic                                 hrx_tready,
  input  logic [HOST_W-1:0]                    hrx_tdata,
  input  logic [HOST_BYTES-1:0]                hrx_tkeep,
  input  logic                                 hrx_tlast,
  input  logic [LANE_W-1:0]                    hrx_tid,
  input  logic [HRX_USER_W-1:0]                hrx_tuser,

  // Host transmit
  output logic                                 htx_tvalid,
  input  logic                                 htx_tready,
  output logic [HOST_W-1:0]                    htx_tdata,
  output logic [HOST_BYTES-1:0]                htx_tkeep,
  output logic                                 htx_tlast,
  output logic [LANE_W-1:0]                    htx_tdest,
  output logic [HTX_USER_W-1:0]                htx_tuser,

  // Pause per lane and class
  output logic [PAUSE_W-1:0]                   pause_out,
  input  logic [PAUSE_W-1:0]                   pause_in,

  // Fabric links
  output logic [NUM_LINKS-1:0][LINK_W-1:0]     link_tx_data,
  output logic [NUM_LINKS-1:0]                 link_tx_valid,
  input  logic [NUM_LINKS-1:0]                 link_tx_ready,
  input  logic [NUM_LINKS-1:0][LINK_W-1:0]     link_rx_data,
  input  logic [NUM_LINKS-1:0]                 link_rx_valid,
  input  logic [NUM_LINKS-1:0]                 link_block_lock,

  // Register port
  input  logic [APB_ADDR_W-1:0]                paddr,
  input  logic                                 psel,
  input  logic                                 penable,
  input  logic                                 pwrite,
  input  logic [APB_DATA_W-1:0]                pwdata,
  input  logic [APB_DATA_W/8-1:0]              pstrb,
  output logic [APB_DATA_W-1:0]                prdata,
  output logic                                 pready,
  output logic                                 pslverr,

  output logic                                 irq
);

  config_t                      cfg;
  logic                         hrx_ready_held;
  logic                         htx_valid_held;
  logic [NUM_LINKS-1:0]         link_tx_valid_held;
  logic [PAUSE_W-1:0]           pause_held;
  logic                         irq_held;
  logic                         ibm_init_done;
  logic                         eoq_init_done;

  logic                         timer_hold;
  logic [NUM_LINKS-1:0]         link_local_xoff;

  hrx_events_t                  hrx_events;
  ibm_events_t                  ibm_events;
  logic [ICOUNT_W-1:0]          ingress_slots;
  vca_events_t                  vca_events;
  dsp_events_t                  dsp_events;
  lnk_events_t [NUM_LINKS-1:0]  lnk_events;
  logic                         merge_dropped;
  hlt_events_t                  hlt_events;
  hlt_status_t                  hlt_status;
  rst_events_t                  rst_events;
  logic [NUM_ADAPTERS-1:0][RESTART_W-1:0] peer_number;
  logic [NUM_ADAPTERS-1:0]      peer_recorded;
  logic [RESTART_STATE_W-1:0]   restart_peer_state;

  // Multicast backpressure from the egress queues to the dispatchers of every adapter
  logic [NUM_CLASSES-1:0]       mc_congested;
  logic                         mc_pause_send;
  logic [NUM_CLASSES-1:0]       mc_pause_classes;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_pause_received;
  logic [NUM_CLASSES-1:0]       mc_stopped;
  ero_events_t                  ero_events;
  eoq_events_t                  eoq_events;
  ecs_events_t                  ecs_events;
  eps_events_t                  eps_events;
  logic [NUM_LANES-1:0]         egress_lanes_busy;
  mcp_events_t                  mcp_events;
  mcp_status_t                  mcp_status;
  host_tap_t                    hrx_tap;
  logic [NUM_MC_GROUPS-1:0]     mc_group_valid;
  host_tap_t                    htx_tap;

  // Quiet the handshake outputs on the edge that samples reset. The flops behind them clear
  // only at that edge, and no transfer may complete while rst_n is low.
  assign hrx_tready    = hrx_ready_held && rst_n;
  assign htx_tvalid    = htx_valid_held && rst_n;
  assign link_tx_valid = link_tx_valid_held & {NUM_LINKS{rst_n}};
  assign pause_out     = pause_held & {PAUSE_W{rst_n}};
  assign irq           = irq_held && rst_n;

  // Tap the host buses for the statistics
  assign hrx_tap.beat   = hrx_tvalid && hrx_tready;
  assign hrx_tap.lane   = hrx_tid;
  assign hrx_tap.tclass = hrx_tuser[FPORT_W+:CLASS_W];
  assign hrx_tap.keep   = hrx_tkeep;
  assign hrx_tap.last   = hrx_tlast;
  assign htx_tap.beat   = htx_tvalid && htx_tready;
  assign htx_tap.lane   = htx_tdest;
  assign htx_tap.tclass = htx_tuser[CLASS_W-1:0];
  assign htx_tap.keep   = htx_tkeep;
  assign htx_tap.last   = htx_tlast;

  // Unit interfaces
  bvx_table_if #(
      .ADDR_W(FPORT_W),
      .DATA_W($bits(port_map_t))
  ) port_map_table (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_table_if #(
      .ADDR_W(MCGROUP_W),
      .DATA_W(NUM_ADAPTERS)
  ) mc_adapter_table (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_table_if #(
      .ADDR_W(MCGROUP_W),
      .DATA_W(NUM_LANES)
  ) mc_lane_table (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_table_if #(
      .ADDR_W(SOURCE_STAT_W),
      .DATA_W(STAT_W)
  ) source_stats (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_hrx_ibm_if host_buffer (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_enqueue_if enqueue (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_token_if token (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_service_if service (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_service_done_if service_done (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_icell_if ingress_cells (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_msg_if status_out (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_msg_if grant_out (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_msg_if grant_in (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_topup_if topup (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_msg_if status_in (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_reach_if reach (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_flush_if unreachable_flush (
      .clk(clk),
      .rst_n(rst_n)
  );

  // Lossless multicast permits between the dispatcher and the permit unit
  bvx_msg_if permit_message (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_permit_if permit (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_link_tx_if link_tx[NUM_LINKS] (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_link_rx_if link_rx[NUM_LINKS] (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_msg_if link_msg[NUM_LINKS] (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_link_health_if link_health[NUM_LINKS] (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_ecell_if egress_cells (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_epacket_if egress_packets (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_egress_status_if egress_status (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_eq_read_if queue_read (
      .clk(clk),
      .rst_n(rst_n)
  );

  // Restart messages in from the merge and out to each link
  bvx_msg_if restart_in (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_msg_if restart_link[NUM_LINKS] (
      .clk(clk),
      .rst_n(rst_n)
  );

  // Permit messages from the merge
  bvx_msg_if permit_in (
      .clk(clk),
      .rst_n(rst_n)
  );

  // Peer restart requests from the handshake unit, one per unit with per-peer state
  bvx_peer_reset_if peer_reset_vca (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if peer_reset_dsp (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if peer_reset_ecs (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if peer_reset_ero (
      .clk(clk),
      .rst_n(rst_n)
  );

  // Lossless multicast packets finished by reassembly, for the permit unit
  bvx_mc_done_if mc_done (
      .clk(clk),
      .rst_n(rst_n)
  );

  // Registers, statistics and interrupts
  bvx_reg u_reg (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq_held),
      .cfg(cfg),
      .ibm_init_done(ibm_init_done),
      .eoq_init_done(eoq_init_done),
      .port_map(port_map_table),
      .mc_adapter_table(mc_adapter_table),
      .mc_lane_table(mc_lane_table),
      .source_stats(source_stats),
      .mc_group_valid(mc_group_valid),
      .hrx_events(hrx_events),
      .ibm_events(ibm_events),
      .vca_events(vca_events),
      .dsp_events(dsp_events),
      .lnk_events(lnk_events),
      .merge_dropped(merge_dropped),
      .hlt_events(hlt_events),
      .hlt_status(hlt_status),
      .rst_events(rst_events),
      .restart_peer_state(restart_peer_state),
      .ero_events(ero_events),
      .eoq_events(eoq_events),
      .ecs_events(ecs_events),
      .eps_events(eps_events),
      .mcp_events(mcp_events),
      .mcp_status(mcp_status),
      .hrx_tap(hrx_tap),
      .htx_tap(htx_tap),
      .egress_slots(egress_status.total_slots),
      .egress_lanes_busy(egress_lanes_busy),
      .ingress_slots(ingress_slots)
  );

  // Host receive and segmentation
  bvx_hrx u_hrx (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tvalid(hrx_tvalid),
      .tready(hrx_ready_held),
      .tdata(hrx_tdata),
      .tkeep(hrx_tkeep),
      .tlast(hrx_tlast),
      .tid(hrx_tid),
      .tuser(hrx_tuser),
      .port_map(port_map_table),
      .mc_group_valid(mc_group_valid),
      .buffer(host_buffer),
      .events(hrx_events)
  );

  // Ingress buffer manager
  bvx_ibm u_ibm (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .host(host_buffer),
      .enqueue(enqueue),
      .service(service),
      .topup(topup),
      .flush(unreachable_flush),
      .mc_pause(mc_stopped),
      .service_done(service_done),
      .cells(ingress_cells),
      .pause_out(pause_held),
      .init_done(ibm_init_done),
      .occupancy(ingress_slots),
      .events(ibm_events)
  );

  // VOQ credit accounting
  bvx_vca u_vca (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .enqueue(enqueue),
      .service_done(service_done),
      .cells(ingress_cells),
      .token(token),
      .topup(topup),
      .flush(unreachable_flush),
      .peer_reset(peer_reset_vca),
      .grant_in(grant_in),
      .status_out(status_out),
      .events(vca_events)
  );

  // Ingress dispatcher and sprayer
  bvx_dsp u_dsp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .mc_pause(mc_stopped),
      .token(token),
      .service(service),
      .service_done(service_done),
      .cells(ingress_cells),
      .status_in(status_out),
      .grant_in(grant_out),
      .reach(reach),
      .link_tx(link_tx),
      .mc_adapter_table(mc_adapter_table),
      .flush(unreachable_flush),
      .peer_reset(peer_reset_dsp),
      .permit_in(permit_message),
      .permit(permit),
      .events(dsp_events)
  );

  // Multicast pause toward every adapter
  bvx_mc_pause u_mc_pause (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .congested(mc_congested),
      .send(mc_pause_send),
      .classes(mc_pause_classes)
  );

  // Fabric links
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    bvx_lnk #(
        .LINK_INDEX(link)
    ) u_lnk (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg),
        .pcs_tx_data(link_tx_data[link]),
        .pcs_tx_valid(link_tx_valid_held[link]),
        .pcs_tx_ready(link_tx_ready[link]),
        .pcs_rx_data(link_rx_data[link]),
        .pcs_rx_valid(link_rx_valid[link]),
        .pcs_block_lock(link_block_lock[link]),
        .pause_send(mc_pause_send),
        .pause_classes(mc_pause_classes),
        .pause_received(mc_pause_received[link]),
        .tx(link_tx[link]),
        .rx(link_rx[link]),
        .msg_out(link_msg[link]),
        .restart(restart_link[link]),
        .peer_number(peer_number),
        .peer_recorded(peer_recorded),
        .health(link_health[link]),
        .events(lnk_events[link])
    );

    assign link_local_xoff[link] = link_health[link].local_xoff;
  end

  // Received control messages
  bvx_msg_merge u_msg_merge (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .link_msg(link_msg),
      .pause_received(mc_pause_received),
      .grant_out(grant_in),
      .status_out(status_in),
      .restart_out(restart_in),
      .permit_out(permit_in),
      .mc_stopped(mc_stopped),
      .dropped(merge_dropped)
  );

  // Lossless multicast permits
  bvx_mcp u_mcp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .permit(permit),
      .done(mc_done),
      .message_in(permit_in),
      .message_out(permit_message),
      .flush(unreachable_flush),
      .peer_reset(peer_reset_dsp),
      .events(mcp_events),
      .status(mcp_status)
  );

  // Restart handshake
  bvx_rst u_rst (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .restart_in(restart_in),
      .restart_out(restart_link),
      .reach(reach),
      .peer_reset_vca(peer_reset_vca),
      .peer_reset_dsp(peer_reset_dsp),
      .peer_reset_ecs(peer_reset_ecs),
      .peer_reset_ero(peer_reset_ero),
      .peer_number(peer_number),
      .peer_recorded(peer_recorded),
      .peer_state(restart_peer_state),
      .events(rst_events)
  );

  // Link and plane health monitor
  bvx_hlt u_hlt (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .link(link_health),
      .reach(reach),
      .events(hlt_events),
      .status(hlt_status)
  );

  // Egress shared-buffer output queues
  bvx_eoq u_eoq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .link_rx(link_rx),
      .cells(egress_cells),
      .packets(egress_packets),
      .status(egress_status),
      .host(queue_read),
      .mc_lane_table(mc_lane_table),
      .init_done(eoq_init_done),
      .mc_congested(mc_congested),
      .events(eoq_events)
  );

  // Hold reorder timers while the adapter itself holds cells back
  assign timer_hold = egress_status.admission_stall || (link_local_xoff != '0);

  // Egress reorder and reassembly
  bvx_ero u_ero (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .timer_hold(timer_hold),
      .cells(egress_cells),
      .packets(egress_packets),
      .status(egress_status),
      .source_stats(source_stats),
      .peer_reset(peer_reset_ero),
      .mc_done(mc_done),
      .events(ero_events)
  );

  // Egress credit scheduler
  bvx_ecs u_ecs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .status_in(status_in),
      .grant_out(grant_out),
      .status(egress_status),
      .link_rx_busy(link_local_xoff),
      .peer_reset(peer_reset_ecs),
      .events(ecs_events)
  );

  // Egress port scheduler and host transmit
  bvx_eps u_eps (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .queues(queue_read),
      .tvalid(htx_valid_held),
      .tready(htx_tready),
      .tdata(htx_tdata),
      .tkeep(htx_tkeep),
      .tlast(htx_tlast),
      .tdest(htx_tdest),
      .tuser(htx_tuser),
      .pause_in(pause_in),
      .events(eps_events),
      .lanes_busy(egress_lanes_busy)
  );

endmodule

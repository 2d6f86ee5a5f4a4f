// Egress shared-buffer output queues

module bvx_eoq
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  config_t                    cfg,
         bvx_link_rx_if.admission    link_rx  [NUM_LINKS],
         bvx_ecell_if.source         cells,
         bvx_epacket_if.queues       packets,
         bvx_egress_status_if.queues status,
         bvx_eq_read_if.queues       host,
         bvx_table_if.reader         mc_lane_table,
  output logic                       init_done,
  output logic     [NUM_CLASSES-1:0] mc_congested,
  output eoq_events_t                events
);

  logic         [NUM_LINKS-1:0] link_valid;
  cell_header_t                 link_header       [NUM_LINKS];
  logic         [   SLOT_W-1:0] link_data         [NUM_LINKS];
  logic         [NUM_LINKS-1:0] link_grant;
  logic         [LINK_ID_W-1:0] link_index;
  logic                         link_any;

  logic                         alloc_init_done;
  logic                         release_init_done;
  logic      [NUM_SUBBANKS-1:0] busy_next;
  logic                         enable;
  logic                         free_valid;
  logic         [  ESLOT_W-1:0] free_slot;
  logic                         admit;

  // Routing and check fields of the header end at the link
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t                 admit_header;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                         write_valid;
  logic         [  ESLOT_W-1:0] write_slot;
  logic                         write_first;
  logic                         write_multicast;
  logic         [  CLASS_W-1:0] write_class;
  logic                         release_multicast;
  logic         [  CLASS_W-1:0] release_class;
  logic         [NUM_CLASSES-1:0][ECOUNT_W-1:0] mc_slots;
  logic         [NUM_CLASSES-1:0] mc_over_drop;
  logic                         mc_drop;
  logic                         cell_valid;
  egress_cell_t                 cell_info;

  logic      [   NUM_LANES-1:0] port_lanes;
  logic                         enqueue_first;
  egress_packet_t               enqueue_packet;
  logic      [  REFCOUNT_W-1:0] enqueue_fanout;
  logic                         unread_valid;
  logic                         unread_ready;
  logic      [     ESLOT_W-1:0] unread_head;
  logic      [  CELL_INDEX_W:0] unread_cells;
  logic                         chain_valid;
  logic                         chain_ready;
  logic      [     ESLOT_W-1:0] chain_head;
  logic      [  CELL_INDEX_W:0] chain_cells;

  logic                         second_read;
  logic         [  ESLOT_W-1:0] second_slot;
  logic         [  ESLOT_W-1:0] second_data;

  logic                         release_valid;
  logic         [  ESLOT_W-1:0] release_slot;
  logic                         enqueue;
  logic                         stall;

  assign init_done = alloc_init_done && release_init_done;
  assign enable    = cfg.run && init_done;

  // Gather link receive buffers
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign link_valid[link]         = link_rx[link].cell_valid;
    assign link_header[link]        = link_rx[link].header;
    assign link_data[link]          = link_rx[link].data;
    assign link_rx[link].cell_ready = admit && link_grant[link];
  end

  // Pick one link per cycle
  bvx_rr_arbiter #(
    .N(NUM_LINKS)
  ) u_link_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(link_valid),
    .advance(admit),
    .grant(link_grant),
    .grant_index(link_index),
    .grant_valid(link_any)
  );

  // Admit when a slot is free and reorder can take the cell
  assign admit        = enable && link_any && free_valid && (!cell_valid || cells.ready);
  assign admit_header = link_header[link_index];
  assign stall        = enable && link_any && !free_valid;

  // Slot in a sub-bank that the transmit side does not read while the cell is written
  bvx_eoq_alloc u_alloc (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(alloc_init_done),
    .busy(busy_next),
    .push(release_valid),
    .push_slot(release_slot),
    .head_valid(free_valid),
    .head_slot(free_slot),
    .pop(admit)
  );

  // Register the admitted cell, then write it whole
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      cell_valid  <= 1'b0;
    end else begin
      write_valid <= admit;
      if (admit) cell_valid <= 1'b1;
      else if (cells.ready) cell_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      write_slot <= free_slot;
      write_first <= admit_header.first;
      write_multicast <= (admit_header.cell_type == CELL_MULTICAST);
      write_class <= admit_header.tclass;
      cell_info <= '{
          slot: free_slot,
          link: link_index,
          src_adapter: admit_header.src_adapter,
          dst_lane: admit_header.dst_lane,
          tclass: admit_header.tclass,
          multicast: (admit_header.cell_type == CELL_MULTICAST),
          mc_group: admit_header.mc_group,
          seq: admit_header.seq,
          packet_seq: admit_header.packet_seq,
          cell_index: admit_header.cell_index,
          first: admit_header.first,
          last: admit_header.last,
          length: admit_header.length
      };
    end
  end

  assign cells.valid = cell_valid;
  assign cells.info  = cell_info;

  // Cell buffer, whose pin flops register the admitted cell
  bvx_eoq_buffer u_buffer (
    .clk(clk),
    .rst_n(rst_n),
    .write(admit),
    .write_slot(free_slot),
    .write_data(link_data[link_index]),
    .read(host.bank_read),
    .read_slot(host.bank_slot),
    .read_data(host.bank_data),
    .busy_next(busy_next)
  );

  // Cell links read by the port scheduler
  bvx_eoq_links u_links (
    .clk(clk),
    .rst_n(rst_n),
    .cell_write(write_valid),
    .cell_slot(write_slot),
    .cell_first(write_first),
    .link_valid(packets.link_valid),
    .link_from(packets.link_from),
    .link_to(packets.link_to),
    .next_read(second_read),
    .next_slot(second_slot),
    .next_data(second_data),
    .skip_read(host.skip_read),
    .skip_slot(host.skip_slot),
    .skip_data(host.skip_data),
    .third_read(host.third_read),
    .third_slot(host.third_slot),
    .third_data(host.third_data)
  );

  // Free unread multicast packets ahead of reassembly drops
  assign chain_valid        = unread_valid || packets.free_valid;
  assign chain_head         = unread_valid ? unread_head : packets.free_head;
  assign chain_cells        = unread_valid ? unread_cells : packets.free_cells;
  assign unread_ready       = chain_ready;
  assign packets.free_ready = chain_ready && !unread_valid;

  // Reference counts, walker and release
  bvx_eoq_release u_release (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .init_done(release_init_done),
    .link_valid(packets.link_valid),
    .link_from(packets.link_from),
    .link_to(packets.link_to),
    .cell_write(write_valid),
    .cell_slot(write_slot),
    .cell_multicast(write_multicast),
    .cell_class(write_class),
    .host_free_valid(host.free_valid),
    .host_free_slot(host.free_slot),
    .host_free_fanout(host.free_fanout),
    .chain_valid(chain_valid),
    .chain_ready(chain_ready),
    .chain_head(chain_head),
    .chain_cells(chain_cells),
    .release_valid(release_valid),
    .release_slot(release_slot),
    .release_multicast(release_multicast),
    .release_class(release_class)
  );

  // Count multicast slots per class and compare them with the thresholds
  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_class
    logic counted;
    logic released;

    assign counted  = write_valid && write_multicast && (write_class == CLASS_W'(tclass));
    assign released = release_valid && release_multicast && (release_class == CLASS_W'(tclass));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mc_slots[tclass]     <= '0;
        mc_over_drop[tclass] <= 1'b0;
        mc_congested[tclass] <= 1'b0;
      end else begin
        mc_slots[tclass]     <= mc_slots[tclass] + ECOUNT_W'(counted) - ECOUNT_W'(released);
        mc_over_drop[tclass] <= (mc_slots[tclass] > cfg.eoq_mc_drop_threshold);
        mc_congested[tclass] <= (mc_slots[tclass] > cfg.eoq_mc_congestion_threshold);
      end
    end
  end

  // Drop a whole multicast packet of a lossy class above the threshold
  assign mc_drop = packets.packet.multicast && !cfg.lossless[packets.packet.tclass] &&
      mc_over_drop[packets.packet.tclass];

  // Multicast replication, held while packets are handed back, since both write the packet links
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      port_lanes[lane] = (port_of_lane(cfg.breakout, LANE_W'(lane)) == LANE_W'(lane)) && cfg.lane_enable[lane];
    end
  end

  bvx_eoq_replicate u_replicate (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .port_lanes(port_lanes),
    .packet_valid(packets.packet_valid),
    .packet_ready(packets.packet_ready),
    .packet(packets.packet),
    .drop(mc_drop),
    .hold(host.return_valid),
    .lane_table(mc_lane_table),
    .enqueue(enqueue),
    .enqueue_first(enqueue_first),
    .enqueue_packet(enqueue_packet),
    .enqueue_fanout(enqueue_fanout),
    .drop_valid(unread_valid),
    .drop_ready(unread_ready),
    .drop_head(unread_head),
    .drop_cells(unread_cells)
  );

  // Packet queues
  bvx_eoq_queues u_queues (
    .clk(clk),
    .rst_n(rst_n),
    .enqueue(enqueue),
    .enqueue_first(enqueue_first),
    .enqueue_packet(enqueue_packet),
    .enqueue_fanout(enqueue_fanout),
    .pop(host.pop_valid),
    .pop_queue(host.pop_queue),
    .popped_valid(host.packet_valid),
    .popped_packet(host.packet),
    .popped_fanout(host.packet_fanout),
    .popped_second(host.packet_second),
    .nonempty(host.nonempty),
    .second_read(second_read),
    .second_slot(second_slot),
    .second_data(second_data),
    .giveback(host.return_valid),
    .giveback_queue(host.return_queue),
    .giveback_slot(host.return_slot),
    .slot_free(host.free_valid),
    .slot_free_queue(host.free_queue),
    .queue_slots(status.queue_slots)
  );

  // Arrivals, occupancy and stall
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.arrival_valid     <= 1'b0;
      status.arrival_flow      <= '0;
      status.arrival_bytes     <= '0;
      status.arrival_multicast <= 1'b0;
      status.total_slots       <= '0;
      status.admission_stall   <= 1'b0;
      events                   <= '0;
    end else begin
      status.arrival_valid     <= admit;
      status.arrival_flow      <= flow_index(admit_header.dst_lane, admit_header.tclass, admit_header.src_adapter);
      status.arrival_bytes     <= admit_header.length;
      status.arrival_multicast <= (admit_header.cell_type == CELL_MULTICAST);
      status.total_slots       <= status.total_slots + ECOUNT_W'(admit) - ECOUNT_W'(release_valid);
      status.admission_stall   <= stall;
      events.cell_admitted     <= admit;
      events.packet_enqueued   <= enqueue;
      events.stall_cycle       <= stall;
    end
  end

endmodule

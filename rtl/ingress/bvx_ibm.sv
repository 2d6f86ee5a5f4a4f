// Ingress buffer manager

module bvx_ibm
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  config_t                                 cfg,
         bvx_hrx_ibm_if.ibm                       host,
         bvx_enqueue_if.source                    enqueue,
         bvx_service_if.sink                      service,
         bvx_topup_if.sink                        topup,
         bvx_flush_if.queue                       flush,
  input  logic                     [NUM_MCQS-1:0] mc_pause,
         bvx_service_done_if.source               service_done,
         bvx_icell_if.source                      cells,
  output logic                      [PAUSE_W-1:0] pause_out,
  output logic                                    init_done,
  output logic                     [ICOUNT_W-1:0] occupancy,
  output ibm_events_t                             events
);

  localparam int unsigned INIT_STEPS = ING_SLOTS / 2;
  localparam int unsigned INIT_W = ISLOT_W - 1;
  localparam int unsigned FLOWS = NUM_LANES * NUM_CLASSES;
  localparam int unsigned NEED_W = ICOUNT_W + 1;
  localparam int unsigned MINUS_W = CELLS_W + 1;

  // Slots kept back from lossy packets beyond the reserve, for the lag of the free count
  localparam int unsigned LOSSY_MARGIN = 24;

  // Cells that a flow can take between its count and the first beat that reads its flag
  localparam int unsigned ROOM_MARGIN = 4;

  logic                                                      init_valid;
  logic            [               INIT_W-1:0]               init_index;
  logic                                                      table_init;
  logic                                                      release_valid;
  logic            [              ISLOT_W-1:0]               release_slot;
  logic            [              CLASS_W-1:0]               release_class;
  logic            [               LANE_W-1:0]               release_lane;
  logic                                                      discard_valid;
  logic            [              ISLOT_W-1:0]               discard_slot;
  logic                                                      drop_ready;
  logic            [                ISLOT_W:0]               free_count;
  append_t                                                   append;
  logic            [              ISLOT_W-1:0]               append_link;
  logic            [             QCOUNT_W-1:0]               voq_occupancy;
  logic                                                      active_valid;
  logic            [             IQUEUE_W-1:0]               active_queue;
  dequeue_totals_t                                           active_totals;
  logic                                                      writeback_valid;
  logic            [             IQUEUE_W-1:0]               writeback_queue;
  dequeue_totals_t                                           writeback_totals;
  logic                                                      bank_read;
  logic            [              ISLOT_W-1:0]               bank_read_slot;
  logic            [               SLOT_W-1:0]               bank_read_data;
  logic                                                      read_ahead;
  logic            [              ISLOT_W-1:0]               read_ahead_slot;
  logic                                                      read_issue;
  logic            [              ISLOT_W-1:0]               read_issue_slot;
  logic                                                      dropped;
  logic                                                      appended;
  logic            [             IQUEUE_W-1:0]               packet_queue;
  packet_info_t                                              packet_info;
  logic            [                FLOWS-1:0][ICOUNT_W-1:0] flow_held;
  logic            [                FLOWS-1:0][ICOUNT_W-1:0] flow_held_next;
  logic            [                FLOWS-1:0][ MINUS_W-1:0] flow_minus;
  logic            [                      1:0]               popped;
  logic            [              CLASS_W-1:0]               popped_class;
  logic            [               LANE_W-1:0]               popped_lane;
  logic            [          NUM_CLASSES-1:0][ICOUNT_W-1:0] class_taken;
  logic            [                FLOWS-1:0][ICOUNT_W-1:0] flow_taken;
  logic            [          NUM_CLASSES-1:0][ICOUNT_W-1:0] voq_limit;
  logic            [          NUM_CLASSES-1:0][ICOUNT_W-1:0] class_limit;
  logic            [              PKT_LEN_W-1:0]             packet_limit;
  logic            [                      7:0]               packet_units;
  logic            [              CELLS_W-1:0]               max_cells;
  logic            [          NUM_CLASSES-1:0]               class_room;
  logic            [                FLOWS-1:0]               flow_room;
  logic            [              CLASS_W-1:0]               discard_class;
  logic            [               LANE_W-1:0]               discard_lane;
  logic                                                      refused;
  logic            [              ISLOT_W-1:0]               refused_head;
  logic            [              ISLOT_W-1:0]               refused_second;
  logic            [              ISLOT_W-1:0]               refused_third;
  logic            [              ISLOT_W-1:0]               refused_tail;
  logic            [              CELLS_W-1:0]               refused_cells;
  logic            [              CLASS_W-1:0]               refused_tclass;
  logic            [               LANE_W-1:0]               refused_lane;
  logic                                                      refused_voq;
  logic                                                      refused_flush;
  logic                                                      flush_drop;
  logic            [             ICOUNT_W-1:0]               flushed_owed;
  logic                                                      refused_class;
  logic                                                      refused_headroom;
  logic                                                      dropped_early;
  logic                                                      refused_class_late;
  logic                                                      refused_headroom_late;
  logic            [              ISLOT_W-1:0]               early_head;
  logic            [              ISLOT_W-1:0]               early_second;
  logic            [              ISLOT_W-1:0]               early_third;
  logic            [              ISLOT_W-1:0]               early_tail;
  logic            [              CELLS_W-1:0]               early_cells;
  logic            [              CLASS_W-1:0]               early_class;
  logic            [               LANE_W-1:0]               early_lane;
  logic                                                      dropped_late;
  logic            [              ISLOT_W-1:0]               dropped_head;
  logic            [              ISLOT_W-1:0]               dropped_second;
  logic            [              ISLOT_W-1:0]               dropped_third;
  logic            [              ISLOT_W-1:0]               dropped_tail;
  logic            [              CELLS_W-1:0]               dropped_cells;
  logic            [              CLASS_W-1:0]               dropped_class;
  logic            [               LANE_W-1:0]               dropped_lane;
  logic                                                      discard_push;
  logic            [PAUSE_W-1:0]                             pause_state;
  logic            [               NEED_W-1:0]               lossless_level;
  logic            [                FLOWS-1:0]               guarded;
  logic                                                      shared_pause;
  logic            [                FLOWS-1:0]               shared_paused;
  logic            [              ISLOT_W:0]                 lossy_spare;

  // Clear the queue tables after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_valid <= 1'b1;
      init_index <= '0;
      init_done  <= 1'b0;
    end else if (init_valid) begin
      init_index <= init_index + 1'b1;
      if (init_index == INIT_W'(INIT_STEPS - 1)) begin
        init_valid <= 1'b0;
        init_done  <= 1'b1;
      end
    end
  end

  assign table_init = init_valid && (init_index < INIT_W'(NUM_IQUEUES));

  // Accept host beats once initialized and while dropped chains have room
  assign host.ready = init_done && drop_ready;

  // Delay each cell read by two cycles, so that the allocator knows one cycle
  // ahead which sub-bank is read and keeps the host writes out of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ahead <= 1'b0;
      read_issue <= 1'b0;
    end else begin
      read_ahead <= bank_read;
      read_issue <= read_ahead;
    end
  end

  always_ff @(posedge clk) begin
    read_ahead_slot <= bank_read_slot;
    read_issue_slot <= read_ahead_slot;
  end

  bvx_ibm_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .discard_valid(discard_valid),
      .discard_slot(discard_slot),
      .exclude_valid(read_ahead),
      .exclude_subbank(subbank_of(read_ahead_slot)),
      .free_valid(host.free_valid),
      .free_slot(host.free_slot),
      .free_pop(host.free_pop),
      .free_count(free_count)
  );

  // Cell buffer in row sub-banks
  bvx_ibm_cells u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .cell_write(host.cell_write),
      .cell_slot(host.cell_slot),
      .cell_data(host.cell_data),
      .tail_write(host.tail_write),
      .tail_slot(host.tail_slot),
      .tail_data(host.tail_data),
      .read(read_issue),
      .read_slot(read_issue_slot),
      .read_data(bank_read_data)
  );

  // Release dropped chains, from host receive two cycles late so that they line up
  // with the chains that admission refuses. A packet refused at its first beat holds no
  // cell and only passes through for its count.
  assign dropped = host.packet_valid && ((host.packet.drop != DROP_NONE) ||
                   host.packet_over_class || host.packet_over_headroom);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped_early         <= 1'b0;
      dropped_late          <= 1'b0;
      refused_class         <= 1'b0;
      refused_headroom      <= 1'b0;
      refused_class_late    <= 1'b0;
      refused_headroom_late <= 1'b0;
    end else begin
      dropped_early         <= dropped;
      dropped_late          <= dropped_early;
      refused_class    <= host.packet_valid && (host.packet.drop == DROP_NONE) && host.packet_over_class;
      refused_headroom <= host.packet_valid && (host.packet.drop == DROP_NONE) &&
                          host.packet_over_headroom;
      refused_class_late    <= refused_class;
      refused_headroom_late <= refused_headroom;
    end
  end

  always_ff @(posedge clk) begin
    early_head     <= host.packet.head;
    early_second   <= host.packet_second;
    early_third    <= host.packet_third;
    early_tail     <= host.packet.tail;
    early_cells    <= host.packet.cells;
    early_class    <= host.packet.tclass;
    early_lane     <= host.packet.src_lane;
    dropped_head   <= early_head;
    dropped_second <= early_second;
    dropped_third  <= early_third;
    dropped_tail   <= early_tail;
    dropped_cells  <= early_cells;
    dropped_class  <= early_class;
    dropped_lane   <= early_lane;
  end

  assign discard_push = dropped_late || refused;

  bvx_ibm_discard u_discard (
      .clk(clk),
      .rst_n(rst_n),
      .link_valid(host.link_valid),
      .link_from(host.link_from),
      .link_to(host.link_to),
      .drop_valid(discard_push),
      .drop_head(refused ? refused_head : dropped_head),
      .drop_second(refused ? refused_second : dropped_second),
      .drop_third(refused ? refused_third : dropped_third),
      .drop_tail(refused ? refused_tail : dropped_tail),
      .drop_cells(refused ? refused_cells : dropped_cells),
      .drop_class(refused ? refused_tclass : dropped_class),
      .drop_lane(refused ? refused_lane : dropped_lane),
      .drop_ready(drop_ready),
      .free_valid(discard_valid),
      .free_slot(discard_slot),
      .free_class(discard_class),
      .free_lane(discard_lane)
  );

  // Append good packets that hold cells
  assign appended     = host.packet_valid && !dropped && (host.packet.cells != '0);
  assign packet_queue = queue_of(host.packet.multicast, host.packet.dst_port, host.packet.tclass);

  always_comb begin
    packet_info             = '0;
    packet_info.head        = host.packet.head;
    packet_info.second      = host.packet_second;
    packet_info.third       = host.packet_third;
    packet_info.tail        = host.packet.tail;
    packet_info.cells       = host.packet.cells;
    packet_info.bytes       = host.packet.bytes;
    packet_info.dst_port    = host.packet.dst_port;
    packet_info.dst_adapter = host.packet.dst_adapter;
    packet_info.dst_lane    = host.packet.dst_lane;
    packet_info.tclass      = host.packet.tclass;
    packet_info.src_lane    = host.packet.src_lane;
    packet_info.multicast   = host.packet.multicast;
    packet_info.mc_group    = host.packet.mc_group;
  end

  bvx_ibm_enqueue u_enqueue (
      .clk(clk),
      .rst_n(rst_n),
      .init_valid(table_init),
      .init_index(init_index[QUEUE_ADDR_W-1:0]),
      .packet_valid(appended),
      .packet_queue(packet_queue),
      .packet_info(packet_info),
      .admit_enable(cfg.ing_admit_enable),
      .flush(flush.flush),
      .lossless(cfg.lossless),
      .voq_limit(voq_limit),
      .active_valid(active_valid),
      .active_queue(active_queue),
      .active_totals(active_totals),
      .writeback_valid(writeback_valid),
      .writeback_queue(writeback_queue),
      .writeback_totals(writeback_totals),
      .append(append),
      .append_link(append_link),
      .occupancy(voq_occupancy),
      .refused(refused),
      .refused_head(refused_head),
      .refused_second(refused_second),
      .refused_third(refused_third),
      .refused_tail(refused_tail),
      .refused_cells(refused_cells),
      .refused_tclass(refused_tclass),
      .refused_lane(refused_lane),
      .refused_voq(refused_voq),
      .refused_flush(refused_flush)
  );

  // Serve queues
  bvx_ibm_dequeue u_dequeue (
      .clk(clk),
      .rst_n(rst_n),
      .cell_size(cfg.cell_size),
      .enable(init_done),
      .init_valid(table_init),
      .init_index(init_index[QUEUE_ADDR_W-1:0]),
      .link_valid(host.link_valid),
      .link_from(host.link_from),
      .link_to(host.link_to),
      .append(append),
      .append_link(append_link),
      .service(service),
      .topup(topup),
      .flush(flush.flush),
      .flush_drop(flush_drop),
      .mc_pause(mc_pause),
      .cells(cells),
      .service_done(service_done),
      .bank_read(bank_read),
      .bank_read_slot(bank_read_slot),
      .bank_read_data(bank_read_data),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .release_class(release_class),
      .release_lane(release_lane),
      .active_valid(active_valid),
      .active_queue(active_queue),
      .active_totals(active_totals),
      .writeback_valid(writeback_valid),
      .writeback_queue(writeback_queue),
      .writeback_totals(writeback_totals)
  );

  // Queued packet events toward credit accounting
  assign enqueue.valid       = append.valid;
  assign enqueue.queue_id    = append.queue_id;
  assign enqueue.bytes       = append.info.bytes;
  assign enqueue.cells       = append.info.cells;
  assign enqueue.dst_adapter = append.info.dst_adapter;
  assign enqueue.dst_lane    = append.info.dst_lane;

  // Slots held per source lane and class from each packet end, for pause. Drops and
  // read-outs are gathered one cycle ahead, so that only the packet end from host receive
  // arrives late in the cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flow_minus <= '0;
    end else begin
      for (int flow = 0; flow < FLOWS; flow++) begin
        flow_minus[flow] <=
            ((dropped && ({host.packet.src_lane, host.packet.tclass} == (LANE_W + CLASS_W)'(flow))) ?
             MINUS_W'(host.packet_counted) : '0)
            + ((refused && ({refused_lane, refused_tclass} == (LANE_W + CLASS_W)'(flow))) ?
               MINUS_W'(refused_cells) : '0)
            + MINUS_W'(release_valid && ({release_lane, release_class} == (LANE_W + CLASS_W)'(flow)));
      end
    end
  end

  always_comb begin
    for (int flow = 0; flow < FLOWS; flow++) begin
      flow_held_next[flow] = flow_held[flow] - ICOUNT_W'(flow_minus[flow])
          + ((host.end_valid && ({host.end_lane, host.end_class} == (LANE_W + CLASS_W)'(flow))) ?
             ICOUNT_W'(host.end_cells) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flow_held <= '0;
    else flow_held <= flow_held_next;
  end

  // Count slots from the cycle after they are taken, per class and per source lane and
  // class, for admission and the lossless reservation. The pops are registered first,
  // because they come late in the cycle from the host beat.
  always_ff @(posedge clk) begin
    if (!rst_n) popped <= '0;
    else popped <= host.free_pop;
  end

  always_ff @(posedge clk) begin
    popped_class <= host.pop_class;
    popped_lane  <= host.pop_lane;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_taken <= '0;
      flow_taken  <= '0;
    end else begin
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        class_taken[tclass] <= class_taken[tclass]
            + ((popped_class == CLASS_W'(tclass)) ? ICOUNT_W'(popped[0]) + ICOUNT_W'(popped[1]) : '0)
            - ICOUNT_W'(release_valid && (release_class == CLASS_W'(tclass)))
            - ICOUNT_W'(discard_valid && (discard_class == CLASS_W'(tclass)));
      end
      for (int flow = 0; flow < FLOWS; flow++) begin
        flow_taken[flow] <= flow_taken[flow]
            + (({popped_lane, popped_class} == (LANE_W + CLASS_W)'(flow)) ?
               ICOUNT_W'(popped[0]) + ICOUNT_W'(popped[1]) : '0)
            - ICOUNT_W'(release_valid && ({release_lane, release_class} == (LANE_W + CLASS_W)'(flow)))
            - ICOUNT_W'(discard_valid && ({discard_lane, discard_class} == (LANE_W + CLASS_W)'(flow)));
      end
    end
  end

  // Cells of a maximum packet at the configured cell size. A 192-byte cell is three
  // 64-byte units, and the multiply by 171 over 512 divides by three exactly below 256.
  always_ff @(posedge clk) begin
    packet_limit <= (cfg.max_packet < PKT_LEN_W'(MAX_PACKET)) ? cfg.max_packet : PKT_LEN_W'(MAX_PACKET);
    packet_units <= 8'((packet_limit + PKT_LEN_W'(63)) >> 6);
    case (cfg.cell_size)
      CELL_SIZE_192: max_cells <= CELLS_W'(((17'(packet_units) + 17'd2) * 17'd171) >> 9);
      CELL_SIZE_256: max_cells <= CELLS_W'((9'(packet_units) + 9'd3) >> 2);
      default:       max_cells <= CELLS_W'((9'(packet_units) + 9'd1) >> 1);
    endcase
  end

  // Room for a maximum packet under the class limit and under the lossless headroom
  always_ff @(posedge clk) begin
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      class_room[tclass] <= !cfg.ing_admit_enable ||
          ((NEED_W'(class_taken[tclass]) + NEED_W'(max_cells) + NEED_W'(ROOM_MARGIN)) <=
           NEED_W'(class_limit[tclass]));
    end
    for (int flow = 0; flow < FLOWS; flow++) begin
      flow_room[flow] <= (NEED_W'(flow_taken[flow]) + NEED_W'(max_cells) + NEED_W'(ROOM_MARGIN)) <=
                         lossless_level;
    end
  end

  assign host.max_cells  = max_cells;
  assign host.class_room = class_room;
  assign host.flow_room  = flow_room;

  // Scale the limits with the free slots, never below the guaranteed minimum
  always_ff @(posedge clk) begin
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      logic [ICOUNT_W-1:0] scaled;
      scaled = (free_count >> cfg.ing_voq_shift) >> cfg.ing_class_scale[2*tclass+:2];
      voq_limit[tclass] <= (scaled > cfg.ing_admit_minimum) ? scaled : cfg.ing_admit_minimum;
      scaled = (free_count >> cfg.ing_class_shift) >> cfg.ing_class_scale[2*tclass+:2];
      class_limit[tclass] <= (scaled > cfg.ing_admit_minimum) ? scaled : cfg.ing_admit_minimum;
    end
  end

  // Lossless classes of enabled ports, for the shared pause
  always_comb begin
    for (int flow = 0; flow < FLOWS; flow++) begin
      logic [LANE_W-1:0] lane;
      logic [CLASS_W-1:0] tclass;
      lane = LANE_W'(flow / NUM_CLASSES);
      tclass = CLASS_W'(flow % NUM_CLASSES);
      guarded[flow] = cfg.lossless[tclass] && ({1'b0, tclass} < cfg.num_classes) &&
                      cfg.lane_enable[lane] && (port_of_lane(cfg.breakout, lane) == lane);
    end
  end

  always_ff @(posedge clk) lossless_level <= NEED_W'(cfg.ing_xoff_level) + NEED_W'(cfg.ing_headroom);

  // Offer lossy packets the free slots above the lossless reserve
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lossy_spare <= '0;
    end else if (NEED_W'(free_count) > NEED_W'(cfg.ing_reserve) + NEED_W'(LOSSY_MARGIN)) begin
      lossy_spare <= (ISLOT_W + 1)'(NEED_W'(free_count) - NEED_W'(cfg.ing_reserve) - NEED_W'(LOSSY_MARGIN));
    end else begin
      lossy_spare <= '0;
    end
  end

  assign host.lossy_spare = lossy_spare;

  // Slots in use, for the occupancy register
  always_ff @(posedge clk) begin
    if (!rst_n) occupancy <= '0;
    else occupancy <= ICOUNT_W'(ING_SLOTS) - free_count;
  end

  // Pause a lossless source lane and class above XOFF until it falls to XON, in the cycle
  // after the packet end that passes the level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_state <= '0;
    end else begin
      for (int flow = 0; flow < PAUSE_W; flow++) begin
        if (!cfg.lossless[flow%NUM_CLASSES]) pause_state[flow] <= 1'b0;
        else if (flow_held_next[flow] > cfg.ing_xoff_level) pause_state[flow] <= 1'b1;
        else if (flow_held_next[flow] <= cfg.ing_xon_level) pause_state[flow] <= 1'b0;
      end
    end
  end

  // Pause every lossless class of every enabled port while the free slots are below the
  // shared XOFF level, until they are back at the shared XON level
  always_ff @(posedge clk) begin
    if (!rst_n) shared_pause <= 1'b0;
    else if (free_count < cfg.ing_shared_xoff) shared_pause <= 1'b1;
    else if (free_count >= cfg.ing_shared_xon) shared_pause <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) shared_paused <= '0;
    else shared_paused <= shared_pause ? guarded : '0;
  end

  // Hold pause low while reset is asserted, before the first clock edge has cleared the
  // flops as well
  assign pause_out = rst_n ? (pause_state | shared_paused) : '0;

  // A flush drop at the append and one in the service engine can meet in a cycle, and the
  // counter takes one event a cycle, so the second is owed and counted a cycle later. Both can
  // meet in most cycles for as long as the engine drops packets. Each owed event took a packet
  // out of the buffer, and the owed count plus the packets held never grows while anything is
  // owed, so the count is sized for the slot count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed_owed <= '0;
    end else if (refused_flush && flush_drop) begin
      flushed_owed <= flushed_owed + 1'b1;
    end else if (!refused_flush && !flush_drop && (flushed_owed != '0)) begin
      flushed_owed <= flushed_owed - 1'b1;
    end
  end

  // Event pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.packet_enqueued  <= append.valid;
      events.packet_discarded <= discard_push;
      events.drop_voq_limit   <= refused_voq;
      events.drop_class_limit <= refused_class_late;
      events.drop_headroom    <= refused_headroom_late;
      events.packet_flushed   <= refused_flush || flush_drop || (flushed_owed != '0);
    end
  end

endmodule

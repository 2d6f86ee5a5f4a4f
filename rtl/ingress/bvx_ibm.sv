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
         bvx_service_done_if.source               service_done,
         bvx_icell_if.source                      cells,
  output logic                      [PAUSE_W-1:0] pause_out,
  output logic                                    init_done,
  output ibm_events_t                             events
);

  localparam int unsigned INIT_STEPS = ING_SLOTS / 2;
  localparam int unsigned INIT_W = ISLOT_W - 1;
  localparam int unsigned FLOWS = NUM_LANES * NUM_CLASSES;
  localparam int unsigned NEED_W = ICOUNT_W + 1;
  localparam int unsigned QUARTERS = FLOWS / 4;
  localparam int unsigned SIXTEENTHS = FLOWS / 16;
  localparam int unsigned RESERVE_W = NEED_W + $clog2(FLOWS);

  // Slots kept back from lossy packets to cover the five-cycle lag of the reservation sum,
  // in which up to two slots a cycle are taken and one released
  localparam int unsigned LOSSY_MARGIN = 16;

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
  logic            [             ICOUNT_W-1:0]               total_occupancy;
  logic            [          NUM_CLASSES-1:0][ICOUNT_W-1:0] class_occupancy;
  logic            [NUM_LANES*NUM_CLASSES-1:0][ICOUNT_W-1:0] lane_class_occupancy;
  logic            [          NUM_CLASSES-1:0][ICOUNT_W-1:0] voq_limit;
  logic            [          NUM_CLASSES-1:0][ICOUNT_W-1:0] class_limit;
  logic            [             ICOUNT_W-1:0]               headroom_limit;
  logic                                                      refused;
  logic            [              ISLOT_W-1:0]               refused_head;
  logic            [              ISLOT_W-1:0]               refused_second;
  logic            [              ISLOT_W-1:0]               refused_tail;
  logic            [              CELLS_W-1:0]               refused_cells;
  logic                                                      refused_voq;
  logic                                                      refused_class;
  logic                                                      refused_headroom;
  logic                                                      dropped_late;
  logic            [              ISLOT_W-1:0]               dropped_head;
  logic            [              ISLOT_W-1:0]               dropped_second;
  logic            [              ISLOT_W-1:0]               dropped_tail;
  logic            [              CELLS_W-1:0]               dropped_cells;
  logic                                                      discard_push;
  logic            [PAUSE_W-1:0]                             pause_state;
  logic            [               NEED_W-1:0]               lossless_level;
  logic            [                FLOWS-1:0]               guarded;
  logic            [                FLOWS-1:0][  NEED_W-1:0] flow_need;
  logic            [             QUARTERS-1:0][NEED_W+1:0]   quarter_need;
  logic            [           SIXTEENTHS-1:0][NEED_W+3:0]   sixteenth_need;
  logic            [            RESERVE_W-1:0]               reserved;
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

  // Release dropped chains, from host receive one cycle late so that they line up
  // with the chains that admission refuses
  assign dropped = host.packet_valid && (host.packet.drop != DROP_NONE);

  always_ff @(posedge clk) begin
    if (!rst_n) dropped_late <= 1'b0;
    else dropped_late <= dropped;
  end

  always_ff @(posedge clk) begin
    dropped_head   <= host.packet.head;
    dropped_second <= host.packet_second;
    dropped_tail   <= host.packet.tail;
    dropped_cells  <= host.packet.cells;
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
      .drop_tail(refused ? refused_tail : dropped_tail),
      .drop_cells(refused ? refused_cells : dropped_cells),
      .drop_ready(drop_ready),
      .free_valid(discard_valid),
      .free_slot(discard_slot)
  );

  // Append good packets that hold cells
  assign appended     = host.packet_valid && (host.packet.drop == DROP_NONE) && (host.packet.cells != '0);
  assign packet_queue = queue_of(host.packet.multicast, host.packet.dst_port, host.packet.tclass);

  always_comb begin
    packet_info             = '0;
    packet_info.head        = host.packet.head;
    packet_info.second      = host.packet_second;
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
      .init_index(init_index),
      .packet_valid(appended),
      .packet_queue(packet_queue),
      .packet_info(packet_info),
      .admit_enable(cfg.ing_admit_enable),
      .lossless(cfg.lossless),
      .voq_limit(voq_limit),
      .class_limit(class_limit),
      .headroom_limit(headroom_limit),
      .class_occupancy(class_occupancy),
      .lane_class_occupancy(lane_class_occupancy),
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
      .refused_tail(refused_tail),
      .refused_cells(refused_cells),
      .refused_voq(refused_voq),
      .refused_class(refused_class),
      .refused_headroom(refused_headroom)
  );

  // Serve queues
  bvx_ibm_dequeue u_dequeue (
      .clk(clk),
      .rst_n(rst_n),
      .cell_size(cfg.cell_size),
      .enable(init_done),
      .init_valid(table_init),
      .init_index(init_index),
      .link_valid(host.link_valid),
      .link_from(host.link_from),
      .link_to(host.link_to),
      .append(append),
      .append_link(append_link),
      .service(service),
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

  // Queued slots, global, per class and per source lane and class
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_occupancy      <= '0;
      class_occupancy      <= '0;
      lane_class_occupancy <= '0;
    end else begin
      total_occupancy <= total_occupancy + (append.valid ? ICOUNT_W'(append.info.cells) : '0)
                         - ICOUNT_W'(release_valid);
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        class_occupancy[tclass] <= class_occupancy[tclass]
            + ((append.valid && (append.info.tclass == CLASS_W'(tclass))) ?
               ICOUNT_W'(append.info.cells) : '0)
            - ICOUNT_W'(release_valid && (release_class == CLASS_W'(tclass)));
      end
      for (int flow = 0; flow < NUM_LANES * NUM_CLASSES; flow ++) begin
        lane_class_occupancy[flow] <= lane_class_occupancy[flow]
            + ((append.valid && ({append.info.src_lane, append.info.tclass} == (LANE_W + CLASS_W)'(flow))) ?
               ICOUNT_W'(append.info.cells) : '0)
            - ICOUNT_W'(release_valid && ({release_lane, release_class} == (LANE_W + CLASS_W)'(flow)));
      end
    end
  end

  // Scale the limits with the free slots, never below the guaranteed minimum
  always_ff @(posedge clk) begin
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      logic [ICOUNT_W-1:0] scaled;
      scaled = (free_count >> cfg.ing_voq_shift) >> cfg.ing_class_scale[2*tclass+:2];
      voq_limit[tclass] <= (scaled > cfg.ing_admit_minimum) ? scaled : cfg.ing_admit_minimum;
      scaled = (free_count >> cfg.ing_class_shift) >> cfg.ing_class_scale[2*tclass+:2];
      class_limit[tclass] <= (scaled > cfg.ing_admit_minimum) ? scaled : cfg.ing_admit_minimum;
    end
    headroom_limit <= cfg.ing_xoff_level + cfg.ing_headroom;
  end

  // Reserve for every lossless class of every enabled port what it may still take up to
  // XOFF plus headroom, so that lossy packets never use that space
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

  always_ff @(posedge clk) begin
    lossless_level <= NEED_W'(cfg.ing_xoff_level) + NEED_W'(cfg.ing_headroom);
    for (int flow = 0; flow < FLOWS; flow++) begin
      if (guarded[flow] && (NEED_W'(lane_class_occupancy[flow]) < lossless_level))
        flow_need[flow] <= lossless_level - NEED_W'(lane_class_occupancy[flow]);
      else flow_need[flow] <= '0;
    end
  end

  // Sum the reservation in registered groups of four
  always_ff @(posedge clk) begin
    for (int group = 0; group < QUARTERS; group++) begin
      quarter_need[group] <= (NEED_W + 2)'(flow_need[4*group]) + (NEED_W + 2)'(flow_need[4*group+1]) +
                             (NEED_W + 2)'(flow_need[4*group+2]) + (NEED_W + 2)'(flow_need[4*group+3]);
    end
    for (int group = 0; group < SIXTEENTHS; group++) begin
      sixteenth_need[group] <= (NEED_W + 4)'(quarter_need[4*group]) +
                               (NEED_W + 4)'(quarter_need[4*group+1]) +
                               (NEED_W + 4)'(quarter_need[4*group+2]) +
                               (NEED_W + 4)'(quarter_need[4*group+3]);
    end
    reserved <= RESERVE_W'(sixteenth_need[0]) + RESERVE_W'(sixteenth_need[1]) +
                RESERVE_W'(sixteenth_need[2]) + RESERVE_W'(sixteenth_need[3]);
  end

  // Offer lossy packets the free slots beyond the reservation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lossy_spare <= '0;
    end else if ((RESERVE_W + 1)'(free_count) > (RESERVE_W + 1)'(reserved) + (RESERVE_W + 1)'(LOSSY_MARGIN)) begin
      lossy_spare <= (ISLOT_W + 1)'((RESERVE_W + 1)'(free_count) - (RESERVE_W + 1)'(reserved) -
                                    (RESERVE_W + 1)'(LOSSY_MARGIN));
    end else begin
      lossy_spare <= '0;
    end
  end

  assign host.lossy_spare = lossy_spare;

  // Pause a lossless source lane and class above XOFF until it falls to XON
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_state <= '0;
    end else begin
      for (int flow = 0; flow < PAUSE_W; flow++) begin
        if (!cfg.lossless[flow%NUM_CLASSES]) pause_state[flow] <= 1'b0;
        else if (lane_class_occupancy[flow] > cfg.ing_xoff_level) pause_state[flow] <= 1'b1;
        else if (lane_class_occupancy[flow] <= cfg.ing_xon_level) pause_state[flow] <= 1'b0;
      end
    end
  end

  // Hold pause low while reset is asserted, before the first clock edge has cleared the
  // flops as well
  assign pause_out = rst_n ? pause_state : '0;

  // Event pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.packet_enqueued  <= append.valid;
      events.packet_discarded <= discard_push;
      events.drop_voq_limit   <= refused_voq;
      events.drop_class_limit <= refused_class;
      events.drop_headroom    <= refused_headroom;
    end
  end

endmodule

// Functional coverage of the top-level tests

module bvx_cover
  import bvx_pkg::*;
#(
  parameter int NumCounters = 51,
  parameter int NumLinkCounters = 11,
  parameter int NumCauses = 13,
  localparam int NumAllCounters = NumCounters + NUM_LINKS * NumLinkCounters
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               hrx_tvalid,
  input logic                               hrx_tready,
  input logic [LANE_W-1:0]                  hrx_tid,
  input logic                               htx_tvalid,
  input logic                               htx_tready,
  input logic [LANE_W-1:0]                  htx_tdest,
  input logic [PAUSE_W-1:0]                 pause_out,
  input logic [PAUSE_W-1:0]                 pause_in,
  input logic [NUM_LINKS-1:0]               link_tx_valid,
  input logic [NUM_LINKS-1:0]               link_rx_valid,
  input logic [NUM_LINKS-1:0]               link_block_lock,
  input logic [APB_ADDR_W-1:0]              paddr,
  input logic                               psel,
  input logic                               penable,
  input logic                               pwrite,
  input logic                               pready,
  input logic [APB_DATA_W-1:0]              prdata,
  input logic                               irq,
  input config_t                            cfg,
  input hrx_events_t                        hrx_events,
  input dsp_events_t                        dsp_events,
  input ero_events_t                        ero_events,
  input logic [ICOUNT_W-1:0]                ingress_slots,
  input logic                               enqueue_valid,
  input logic [IQUEUE_W-1:0]                enqueue_queue,
  input logic                               done_valid,
  input logic [IQUEUE_W-1:0]                done_queue,
  input logic                               done_empty,
  input logic                               grant_valid,
  input logic                               grant_ready,
  input peer_message_t                      grant_message,
  input logic                               ecell_valid,
  input logic                               ecell_ready,
  input egress_cell_t                       ecell,
  input logic [NumAllCounters-1:0]          counter_event,
  input logic [NumCauses-1:0]               cause_event
);

  localparam longint RecentCycles = 64;
  localparam longint DrainCycles = 512;
  localparam longint LoadCycles = 256;
  localparam longint FloodCycles = 1024;
  localparam longint WrapWindow = 20000;
  localparam longint PlaneGap = 64;
  localparam int LossyMargin = 24;
  localparam longint Never = -1;

  // Register addresses read back by the tests
  localparam logic [APB_ADDR_W-1:0] IrqStatusAddress = 16'h00C0;
  localparam logic [APB_ADDR_W-1:0] SourceStatsBase = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] SourceStatsEnd = 16'h4000 + 16'(NUM_ADAPTERS * 32);

  // Sequence-number quarters for the wrap
  localparam logic [SEQ_W-1:0] SeqLowEnd = 16'h4000;
  localparam logic [SEQ_W-1:0] SeqHighStart = 16'hC000;

  typedef enum int {
    BreakoutOne400,
    BreakoutTwo200,
    BreakoutFour100,
    BreakoutEight50,
    BreakoutMixed
  } breakout_kind_e;

  // Corner-case outcomes
  typedef enum int {
    LockIdle,
    LockTransmitOnly,
    LockReceiveOnly,
    LockCellsInFlight
  } lock_traffic_e;

  typedef enum int {
    ChangeBusy,
    ChangeDrainedNeighborIdle,
    ChangeDrainedNeighborLoaded,
    ChangeWhole
  } change_kind_e;

  typedef enum int {
    LosslessQuiet,
    LosslessFlood,
    LosslessFull,
    LosslessFullFlood
  } lossless_state_e;

  longint cycle;

  // Configuration with traffic
  covergroup cg_config with function sample (
    int cell_size,
    int credit_size,
    int breakout,
    int planes,
    int classes
  );
    cp_cell: coverpoint cell_size {
      bins cell128 = {CELL_SIZE_128};
      bins cell192 = {CELL_SIZE_192};
      bins cell256 = {CELL_SIZE_256};
    }
    cp_credit: coverpoint credit_size {
      bins credit512 = {CREDIT_512};
      bins credit1024 = {CREDIT_1024};
      bins credit2048 = {CREDIT_2048};
      bins credit4096 = {CREDIT_4096};
    }
    cp_breakout: coverpoint breakout {
      bins one400 = {BreakoutOne400};
      bins two200 = {BreakoutTwo200};
      bins four100 = {BreakoutFour100};
      bins eight50 = {BreakoutEight50};
      bins mixed = {BreakoutMixed};
    }
    cp_planes: coverpoint planes {
      bins planes[] = {[1:8]};
    }
    cp_classes: coverpoint classes {
      bins one = {1};
      bins some = {[2:7]};
      bins eight = {8};
    }
    config_cross: cross cp_cell, cp_credit, cp_breakout, cp_planes;
    classes_cross: cross cp_classes, cp_cell;
  endgroup

  // Counter events, each sampled at its first occurrence after reset
  covergroup cg_counter with function sample (int index);
    cp_counter: coverpoint index {
      bins hrx_packets = {0};
      bins hrx_drop_length = {1};
      bins hrx_drop_port = {2};
      bins hrx_drop_class = {3};
      bins hrx_drop_group = {4};
      bins hrx_drop_error = {5};
      bins hrx_drop_buffer = {6};
      bins ibm_enqueued = {7};
      bins ibm_discarded = {8};
      bins vca_grants = {9};
      bins vca_grants_stale = {10};
      bins vca_clamped = {11};
      bins vca_status = {12};
      bins dsp_cells = {13};
      bins dsp_packets = {14};
      bins dsp_messages = {15};
      bins msg_dropped = {16};
      bins ero_late = {17};
      bins ero_skipped = {18};
      bins ero_packet_drops = {19};
      bins ero_overruns = {20};
      bins eoq_cells = {21};
      bins eoq_packets = {22};
      bins eoq_stalls = {23};
      bins ecs_grants = {24};
      bins ecs_status = {25};
      bins ecs_status_stale = {26};
      bins eps_packets = {27};
      bins ibm_drop_voq = {28};
      bins ibm_drop_class = {29};
      bins ibm_drop_headroom = {30};
      bins dsp_mc_drops = {31};
      bins restart_in = {32};
      bins restart_new = {33};
      bins restart_stale = {34};
      bins restart_out = {35};
      bins dsp_flushes = {36};
      bins vca_aged = {37};
      bins vca_refresh = {38};
      bins ibm_flushed = {39};
      bins mcp_given = {40};
      bins mcp_unmatched = {41};
      bins restart_timeouts = {42};
      bins vca_topups = {43};
      bins vca_echo_waits = {44};
      bins vca_flush_charges = {45};
      bins vca_restarts = {46};
      bins mcp_expired = {47};
      bins mcp_taken_back = {48};
      bins mcp_cuts = {49};
      bins eps_drops = {50};
    }
  endgroup

  // Link counter events on any link
  covergroup cg_link_counter with function sample (int index);
    cp_link_counter: coverpoint index {
      bins lnk_cells_out = {0};
      bins lnk_cells_in = {1};
      bins lnk_hec_errors = {2};
      bins lnk_crc_errors = {3};
      bins lnk_misrouted = {4};
      bins lnk_msg_dropped = {5};
      bins lnk_flushed = {6};
      bins lnk_down = {7};
      bins lnk_rx_overflow = {8};
      bins lnk_epoch_cells = {9};
      bins lnk_epoch_messages = {10};
    }
  endgroup

  // Interrupt causes raised, and read back set in IRQ_STATUS
  covergroup cg_cause with function sample (int cause);
    cp_cause: coverpoint cause {
      bins link_fault = {0};
      bins link_up = {1};
      bins host_drop = {2};
      bins reorder_drop = {3};
      bins link_check = {4};
      bins misrouted = {5};
      bins message_buffer = {6};
      bins stale_total = {7};
      bins clamped = {8};
      bins restart_new = {9};
      bins flushed = {10};
      bins permits_refused = {11};
      bins restart_timeout = {12};
    }
  endgroup

  covergroup cg_cause_read with function sample (int cause);
    cp_cause_read: coverpoint cause {
      bins read_set[] = {[0:12]};
    }
  endgroup

  covergroup cg_irq with function sample (bit level);
    cp_irq: coverpoint level {
      bins asserted = {1};
    }
  endgroup

  // Reorder events, global and per source as read back
  covergroup cg_reorder with function sample (int event_kind);
    cp_reorder: coverpoint event_kind {
      bins late = {0};
      bins skipped = {1};
      bins packet_dropped = {2};
      bins overrun = {3};
    }
  endgroup

  covergroup cg_reorder_source with function sample (int event_kind);
    cp_reorder_source: coverpoint event_kind {
      bins late = {0};
      bins skipped = {1};
      bins timed_out = {2};
      bins overrun = {3};
    }
  endgroup

  // Pause per class in both directions
  covergroup cg_pause with function sample (bit to_host, bit rise, int tclass);
    cp_direction: coverpoint to_host {
      bins pause_out = {1};
      bins pause_in = {0};
    }
    cp_edge: coverpoint rise {
      bins asserted = {1};
      bins released = {0};
    }
    cp_class: coverpoint tclass {
      bins tclass[] = {[0:7]};
    }
    pause_cross: cross cp_direction, cp_edge, cp_class;
  endgroup

  // Plane or link losing block lock under traffic
  covergroup cg_lock_loss with function sample (bit whole_plane, int traffic);
    cp_scope: coverpoint whole_plane {
      bins link = {0};
      bins plane = {1};
    }
    cp_traffic: coverpoint traffic {
      bins idle = {LockIdle};
      bins transmit_only = {LockTransmitOnly};
      bins receive_only = {LockReceiveOnly};
      bins cells_in_flight = {LockCellsInFlight};
    }
    lock_cross: cross cp_scope, cp_traffic;
  endgroup

  // Grant arriving after its VOQ drained, by cycles since the drain
  covergroup cg_grant_after_drain with function sample (longint delay);
    cp_delay: coverpoint delay {
      bins just_after = {[0:63]};
      bins later = {[64:1023]};
      bins much_later = {[1024:$]};
    }
  endgroup

  // Sequence-number wrap, and cells from before the wrap arriving after it
  covergroup cg_seq_wrap with function sample (bit multicast, bit straggler, longint lag);
    cp_context: coverpoint multicast {
      bins unicast = {0};
      bins multicast = {1};
    }
    cp_kind: coverpoint straggler {
      bins wrap = {0};
      bins straggler = {1};
    }
    cp_lag: coverpoint lag {
      bins none = {0};
      bins short_lag = {[1:127]};
      bins medium_lag = {[128:511]};
      bins skew_lag = {[512:$]};
    }
    wrap_cross: cross cp_context, cp_kind, cp_lag;
  endgroup

  // Breakout change beside other lane groups
  covergroup cg_breakout_change with function sample (int kind);
    cp_change: coverpoint kind {
      bins busy = {ChangeBusy};
      bins drained_neighbor_idle = {ChangeDrainedNeighborIdle};
      bins drained_neighbor_loaded = {ChangeDrainedNeighborLoaded};
      bins whole_device = {ChangeWhole};
    }
  endgroup

  // Lossless packet joining its queue, by buffer state
  covergroup cg_lossless with function sample (int state);
    cp_state: coverpoint state {
      bins quiet = {LosslessQuiet};
      bins lossy_flood = {LosslessFlood};
      bins buffer_full = {LosslessFull};
      bins full_and_flood = {LosslessFullFlood};
    }
  endgroup

  cg_config            config_cover = new;
  cg_counter           counter_cover = new;
  cg_link_counter      link_counter_cover = new;
  cg_cause             cause_cover = new;
  cg_cause_read        cause_read_cover = new;
  cg_irq               irq_cover = new;
  cg_reorder           reorder_cover = new;
  cg_reorder_source    reorder_source_cover = new;
  cg_pause             pause_cover = new;
  cg_lock_loss         lock_cover = new;
  cg_grant_after_drain grant_cover = new;
  cg_seq_wrap          wrap_cover = new;
  cg_breakout_change   breakout_cover = new;
  cg_lossless          lossless_cover = new;

  // Breakout tree with the bits that have no effect cleared
  function automatic logic [6:0] effective_breakout(logic [6:0] tree);
    logic [6:0] result;
    result = tree;
    if (!result[0]) result = '0;
    if (!result[1]) result[4:3] = '0;
    if (!result[2]) result[6:5] = '0;
    return result;
  endfunction

  function automatic int breakout_kind(logic [6:0] tree);
    case (effective_breakout(tree))
      7'h00:   return BreakoutOne400;
      7'h01:   return BreakoutTwo200;
      7'h07:   return BreakoutFour100;
      7'h7f:   return BreakoutEight50;
      default: return BreakoutMixed;
    endcase
  endfunction

  // First lane and lane count of the port that holds each lane
  localparam int PortW = 8;

  function automatic logic [NUM_LANES*PortW-1:0] port_of_lanes(logic [6:0] tree);
    logic [6:0] split;
    logic [NUM_LANES*PortW-1:0] ports;
    split = effective_breakout(tree);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int base;
      int width;
      base  = 0;
      width = 8;
      if (split[0]) begin
        base  = lane & 4;
        width = 4;
      end
      if (split[0] && split[1+lane/4]) begin
        base  = lane & 6;
        width = 2;
      end
      if (split[0] && split[1+lane/4] && split[3+lane/2]) begin
        base  = lane;
        width = 1;
      end
      ports[lane*PortW+:PortW] = PortW'(base * 16 + width);
    end
    return ports;
  endfunction

  function automatic int active_planes(config_t settings);
    int count;
    count = 0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (settings.plane_enable[plane] && |settings.link_enable[plane*LINKS_PER_PLANE+:LINKS_PER_PLANE]) begin
        count++;
      end
    end
    return count;
  endfunction

  // Count cycles
  always_ff @(posedge clk) cycle <= cycle + 1;

  // Sample the configuration once per setting that carries a packet to the links
  config_t last_config;
  bit      config_sampled;

  always_ff @(posedge clk) begin
    last_config <= cfg;
    if (!rst_n) begin
      config_sampled <= 1'b0;
    end else if (cfg.cell_size != last_config.cell_size || cfg.credit_size != last_config.credit_size ||
                 cfg.breakout != last_config.breakout || cfg.plane_enable != last_config.plane_enable ||
                 cfg.link_enable != last_config.link_enable || cfg.num_classes != last_config.num_classes) begin
      config_sampled <= 1'b0;
    end else if (dsp_events.packet_out && !config_sampled) begin
      config_cover.sample(int'(cfg.cell_size), int'(cfg.credit_size), breakout_kind(cfg.breakout),
                          active_planes(cfg), int'(cfg.num_classes));
      config_sampled <= 1'b1;
    end
  end

  // Fold the per-link counters of the register block over the links
  logic [NumLinkCounters-1:0] link_counter_event;
  logic [NumCounters-1:0]     counter_seen;
  logic [NumLinkCounters-1:0] link_counter_seen;
  logic [NumCauses-1:0]       cause_seen;
  logic                       irq_seen;

  always_comb begin
    link_counter_event = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_counter_event |= counter_event[NumCounters+NumLinkCounters*link+:NumLinkCounters];
    end
  end

  // Sample each event the first time it occurs after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_seen      <= '0;
      link_counter_seen <= '0;
      cause_seen        <= '0;
      irq_seen          <= 1'b0;
    end else begin
      for (int index = 0; index < NumCounters; index++) begin
        if (counter_event[index] && !counter_seen[index]) counter_cover.sample(index);
      end
      for (int index = 0; index < NumLinkCounters; index++) begin
        if (link_counter_event[index] && !link_counter_seen[index]) link_counter_cover.sample(index);
      end
      for (int index = 0; index < NumCauses; index++) begin
        if (cause_event[index] && !cause_seen[index]) cause_cover.sample(index);
      end
      if (irq && !irq_seen) irq_cover.sample(1'b1);
      counter_seen      <= counter_seen | counter_event[NumCounters-1:0];
      link_counter_seen <= link_counter_seen | link_counter_event;
      cause_seen        <= cause_seen | cause_event;
      irq_seen          <= irq_seen | irq;
    end
  end

  // Reorder events
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (ero_events.cell_late) reorder_cover.sample(0);
      if (ero_events.cell_skipped) reorder_cover.sample(1);
      if (ero_events.packet_dropped) reorder_cover.sample(2);
      if (ero_events.window_overrun) reorder_cover.sample(3);
    end
  end

  // Watch register reads for interrupt causes and per-source reorder counts
  logic apb_read_done;
  assign apb_read_done = psel && penable && pready && !pwrite;

  always_ff @(posedge clk) begin
    if (rst_n && apb_read_done) begin
      if (paddr == IrqStatusAddress) begin
        for (int cause = 0; cause < NumCauses; cause++) begin
          if (prdata[cause]) cause_read_cover.sample(cause);
        end
      end

      // Low words of the per-source counters only
      if (paddr >= SourceStatsBase && paddr < SourceStatsEnd && paddr[2] == 1'b0 && prdata != '0) begin
        reorder_source_cover.sample(int'(paddr[4:3]));
      end
    end
  end

  // Pause edges per class
  logic [PAUSE_W-1:0] last_pause_out;
  logic [PAUSE_W-1:0] last_pause_in;

  always_ff @(posedge clk) begin
    last_pause_out <= pause_out;
    last_pause_in  <= pause_in;
    if (rst_n) begin
      for (int bit_index = 0; bit_index < PAUSE_W; bit_index++) begin
        if (pause_out[bit_index] != last_pause_out[bit_index]) begin
          pause_cover.sample(1'b1, pause_out[bit_index], bit_index % NUM_CLASSES);
        end
        if (pause_in[bit_index] != last_pause_in[bit_index]) begin
          pause_cover.sample(1'b0, pause_in[bit_index], bit_index % NUM_CLASSES);
        end
      end
    end
  end

  // Loss of block lock with cells in flight on that link
  longint last_transmit[NUM_LINKS];
  longint last_receive[NUM_LINKS];
  longint last_lock_loss[NUM_LINKS];
  logic [NUM_LINKS-1:0] last_lock;

  always_ff @(posedge clk) begin
    last_lock <= link_block_lock;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (!rst_n) begin
        last_transmit[link]  <= Never;
        last_receive[link]   <= Never;
        last_lock_loss[link] <= Never;
      end else begin
        if (link_tx_valid[link]) last_transmit[link] <= cycle;
        if (link_rx_valid[link]) last_receive[link] <= cycle;
        if (last_lock[link] && !link_block_lock[link] && cfg.link_enable[link] &&
            cfg.plane_enable[link/LINKS_PER_PLANE]) begin
          int  partner;
          bit  transmit;
          bit  receive;
          bit  plane;
          partner  = link ^ 1;
          transmit = last_transmit[link] != Never && cycle - last_transmit[link] <= RecentCycles;
          receive  = last_receive[link] != Never && cycle - last_receive[link] <= RecentCycles;
          plane    = !link_block_lock[partner] && last_lock_loss[partner] != Never &&
                     cycle - last_lock_loss[partner] <= PlaneGap;
          lock_cover.sample(plane, transmit && receive ? LockCellsInFlight :
                                   transmit ? LockTransmitOnly : receive ? LockReceiveOnly : LockIdle);
          last_lock_loss[link] <= cycle;
        end
      end
    end
  end

  // Grants that find their VOQ drained
  longint drained_at[NUM_VOQS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_VOQS; queue++) drained_at[queue] <= Never;
    end else begin
      if (grant_valid && grant_ready && grant_message.message.msg_type == MSG_GRANT) begin
        int queue;
        queue = int'(voq_index(grant_message.message.port, grant_message.message.tclass));
        if (drained_at[queue] != Never) begin
          grant_cover.sample(cycle - drained_at[queue]);
          drained_at[queue] <= Never;
        end
      end
      if (done_valid && done_empty && !done_queue[IQUEUE_W-1]) drained_at[done_queue[VOQ_W-1:0]] <= cycle;
      if (enqueue_valid && !enqueue_queue[IQUEUE_W-1]) drained_at[enqueue_queue[VOQ_W-1:0]] <= Never;
    end
  end

  // Sequence wrap per source and context, as cells reach the egress buffer
  bit     seq_high[2][NUM_ADAPTERS];
  longint wrapped_at[2][NUM_ADAPTERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int context_index = 0; context_index < 2; context_index++) begin
        for (int source = 0; source < NUM_ADAPTERS; source++) begin
          seq_high[context_index][source]   <= 1'b0;
          wrapped_at[context_index][source] <= Never;
        end
      end
    end else if (ecell_valid && ecell_ready) begin
      int context_index;
      int source;
      context_index = ecell.multicast ? 1 : 0;
      source = int'(ecell.src_adapter);
      if (ecell.seq >= SeqHighStart) begin
        if (wrapped_at[context_index][source] != Never &&
            cycle - wrapped_at[context_index][source] < WrapWindow) begin
          wrap_cover.sample(ecell.multicast, 1'b1, cycle - wrapped_at[context_index][source]);
        end else begin
          seq_high[context_index][source] <= 1'b1;
        end
      end else if (ecell.seq < SeqLowEnd && seq_high[context_index][source]) begin
        wrap_cover.sample(ecell.multicast, 1'b0, 0);
        seq_high[context_index][source]   <= 1'b0;
        wrapped_at[context_index][source] <= cycle;
      end
    end
  end

  // Breakout change of drained ports while other lane groups carry traffic
  longint last_beat[NUM_LANES];
  logic [NUM_LANES*PortW-1:0] last_ports;

  always_ff @(posedge clk) begin
    last_ports <= port_of_lanes(cfg.breakout);
    if (!rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) last_beat[lane] <= Never;
    end else begin
      logic [NUM_LANES*PortW-1:0] ports;
      logic [NUM_LANES-1:0] changed;
      bit busy;
      bit loaded;
      ports = port_of_lanes(cfg.breakout);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        changed[lane] = ports[lane*PortW+:PortW] != last_ports[lane*PortW+:PortW];
      end

      // Lanes of a port carry its beats
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [LANE_W-1:0] first;
        first = LANE_W'(ports[lane*PortW+:PortW] >> 4);
        if ((hrx_tvalid && hrx_tready && hrx_tid == first) || (htx_tvalid && htx_tready && htx_tdest == first)) begin
          last_beat[lane] <= cycle;
        end
      end

      if (|changed) begin
        busy   = 1'b0;
        loaded = 1'b0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          bit recent_drain;
          bit recent_load;
          recent_drain = last_beat[lane] != Never && cycle - last_beat[lane] <= DrainCycles;
          recent_load  = last_beat[lane] != Never && cycle - last_beat[lane] <= LoadCycles;
          if (changed[lane] && recent_drain) busy = 1'b1;
          if (!changed[lane] && recent_load) loaded = 1'b1;
        end
        breakout_cover.sample(&changed ? ChangeWhole : busy ? ChangeBusy :
                              loaded ? ChangeDrainedNeighborLoaded : ChangeDrainedNeighborIdle);
      end
    end
  end

  // Lossless packets joining their queue while the buffer is full or lossy packets are refused
  // Full is the point where admission refuses every lossy packet, the reserve plus its margin.
  longint last_buffer_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_buffer_drop <= Never;
    end else begin
      if (hrx_events.drop_buffer) last_buffer_drop <= cycle;
      if (enqueue_valid && cfg.lossless[enqueue_queue[CLASS_W-1:0]]) begin
        bit flood;
        bit full;
        int cell_size_bytes;
        int packet_cells;
        cell_size_bytes = int'(cell_bytes(cfg.cell_size));
        packet_cells    = (int'(cfg.max_packet) + cell_size_bytes - 1) / cell_size_bytes;
        flood = last_buffer_drop != Never && cycle - last_buffer_drop <= FloodCycles;
        full  = int'(ING_SLOTS) - int'(ingress_slots) < int'(cfg.ing_reserve) + LossyMargin + 2 * packet_cells;
        lossless_cover.sample(full && flood ? LosslessFullFlood : full ? LosslessFull :
                              flood ? LosslessFlood : LosslessQuiet);
      end
    end
  end

endmodule

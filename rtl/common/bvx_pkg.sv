// Beaverton-XBAR shared definitions

package bvx_pkg;

  // Select the reduced layout configuration, which keeps every unit and shrinks only counts
`ifdef BVX_REDUCED
  localparam int unsigned NUM_LINKS = 4;
  localparam int unsigned NUM_PLANES = 2;
  localparam int unsigned NUM_ADAPTERS = 32;
  localparam int unsigned NUM_FPORTS = 64;
  localparam int unsigned NUM_MC_GROUPS = 256;
  localparam int unsigned ING_SLOTS = 8192;
  localparam int unsigned EGR_SLOTS = 2048;
  localparam int unsigned REORDER_WINDOW = 256;
`else
  localparam int unsigned NUM_LINKS = 16;
  localparam int unsigned NUM_PLANES = 8;
  localparam int unsigned NUM_ADAPTERS = 128;
  localparam int unsigned NUM_FPORTS = 512;
  localparam int unsigned NUM_MC_GROUPS = 4096;
  localparam int unsigned ING_SLOTS = 16384;
  localparam int unsigned EGR_SLOTS = 8192;
  localparam int unsigned REORDER_WINDOW = 1024;
`endif

  // Fabric dimensions
  localparam int unsigned LINKS_PER_PLANE = NUM_LINKS / NUM_PLANES;
  localparam int unsigned NUM_CLASSES = 8;
  localparam int unsigned NUM_LANES = 8;
  localparam int unsigned NUM_VOQS = NUM_FPORTS * NUM_CLASSES;
  localparam int unsigned NUM_MCQS = NUM_CLASSES;
  localparam int unsigned NUM_IQUEUES = NUM_VOQS + NUM_MCQS;
  localparam int unsigned NUM_EQUEUES = NUM_LANES * NUM_CLASSES;
  localparam int unsigned NUM_FLOWS = NUM_LANES * NUM_CLASSES * NUM_ADAPTERS;

  localparam int unsigned LINK_ID_W = $clog2(NUM_LINKS);
  localparam int unsigned PLANE_W = $clog2(NUM_PLANES);
  localparam int unsigned ADAPTER_W = $clog2(NUM_ADAPTERS);
  localparam int unsigned FPORT_W = $clog2(NUM_FPORTS);
  localparam int unsigned CLASS_W = $clog2(NUM_CLASSES);
  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned VOQ_W = $clog2(NUM_VOQS);
  localparam int unsigned IQUEUE_W = VOQ_W + 1;
  localparam int unsigned MCGROUP_W = $clog2(NUM_MC_GROUPS);
  localparam int unsigned EQUEUE_W = $clog2(NUM_EQUEUES);
  localparam int unsigned FLOW_W = $clog2(NUM_FLOWS);

  // Cell buffers
  localparam int unsigned SLOT_BYTES = 256;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_BYTES = SLOT_BYTES / NUM_BANKS;
  localparam int unsigned BANK_W = BANK_BYTES * 8;
  localparam int unsigned SLOT_W = SLOT_BYTES * 8;
  localparam int unsigned BANK_ID_W = $clog2(NUM_BANKS);
  localparam int unsigned ISLOT_W = $clog2(ING_SLOTS);
  localparam int unsigned ESLOT_W = $clog2(EGR_SLOTS);
  localparam int unsigned ICOUNT_W = ISLOT_W + 1;
  localparam int unsigned ECOUNT_W = ESLOT_W + 1;

  // Reorder
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned WINDOW_W = $clog2(REORDER_WINDOW);

  // Host bus
  localparam int unsigned HOST_W = 1024;
  localparam int unsigned HOST_BYTES = HOST_W / 8;
  localparam int unsigned HOST_BYTE_W = $clog2(HOST_BYTES);
  localparam int unsigned HRX_USER_W = 32;
  localparam int unsigned HTX_USER_W = 16;
  localparam int unsigned PAUSE_W = NUM_LANES * NUM_CLASSES;

  // Packet and cell limits
  localparam int unsigned MIN_PACKET = 64;
  localparam int unsigned MAX_PACKET = 9216;
  localparam int unsigned PKT_LEN_W = $clog2(MAX_PACKET + 1);
  localparam int unsigned MAX_CELLS = MAX_PACKET / 128;
  localparam int unsigned CELL_INDEX_W = $clog2(MAX_CELLS);
  localparam int unsigned CELL_LEN_W = $clog2(SLOT_BYTES + 1);

  // Fabric link
  localparam int unsigned LINK_W = 128;
  localparam int unsigned LINK_BYTES = LINK_W / 8;
  localparam int unsigned MAX_PAYLOAD_BEATS = SLOT_BYTES / LINK_BYTES;
  localparam int unsigned BEAT_COUNT_W = $clog2(MAX_PAYLOAD_BEATS + 1);
  localparam int unsigned MAX_CTL_MESSAGES = 8;

  // Credit protocol
  localparam int unsigned TOTAL_W = 24;
  localparam int unsigned BALANCE_W = 21;

  // Lossless multicast permits
  localparam int unsigned PERMIT_POOL_W = 4;
  localparam int unsigned PERMITS_PER_SOURCE = 2;
  localparam int unsigned PERMIT_ID_W = PERMIT_POOL_W;
  localparam int unsigned GENERATION_W = 4;
  localparam int unsigned PERMIT_TICK_W = 8;
  localparam int unsigned PERMIT_TAG_W = PERMIT_ID_W + GENERATION_W;
  localparam int unsigned PERMIT_RETURNS = PERMITS_PER_SOURCE + 1;

  // Restart handshake
  localparam int unsigned RESTART_W = 8;
  localparam int unsigned RESTART_HALF = 128;
  localparam int unsigned RESTART_STATE_W = RESTART_W + 4;

  // Statistics
  localparam int unsigned STAT_W = 64;

  // Reorder events counted per source: late, skipped, timed out, overrun
  localparam int unsigned SOURCE_EVENTS = 4;
  localparam int unsigned EVENT_INDEX_W = $clog2(SOURCE_EVENTS);
  localparam int unsigned SOURCE_STAT_W = ADAPTER_W + EVENT_INDEX_W;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Initialization after reset, in cycles, before any port takes a transfer
  localparam int unsigned INIT_CYCLES = ING_SLOTS + 16;

  // Spare bits of the link and host formats, which take up what narrower fields free
  localparam int unsigned HEADER_RESERVED_W = LINK_W - 4 - 1 - 2 * ADAPTER_W - FPORT_W - LANE_W - CLASS_W
                                              - MCGROUP_W - 2 * SEQ_W - CELL_INDEX_W - 2 - CELL_LEN_W - 16;
  localparam int unsigned MESSAGE_RESERVED_W = LINK_W - 4 - FPORT_W - CLASS_W - 4 * TOTAL_W;
  localparam int unsigned RESTART_RESERVED_W = LINK_W - 4 - FPORT_W - CLASS_W - 2 * RESTART_W - 2;
  localparam int unsigned PERMIT_RESERVED_W = LINK_W - 4 - CLASS_W - SEQ_W - PERMIT_ID_W - GENERATION_W;
  localparam int unsigned HRX_RESERVED_W = HRX_USER_W - 1 - MCGROUP_W - 1 - CLASS_W - FPORT_W;
  localparam int unsigned HTX_RESERVED_W = HTX_USER_W - 1 - ADAPTER_W - CLASS_W;

  // Cell size setting
  typedef enum logic [1:0] {
    CELL_SIZE_128 = 2'd0,
    CELL_SIZE_192 = 2'd1,
    CELL_SIZE_256 = 2'd2
  } cell_size_e;

  // Credit size setting
  typedef enum logic [1:0] {
    CREDIT_512  = 2'd0,
    CREDIT_1024 = 2'd1,
    CREDIT_2048 = 2'd2,
    CREDIT_4096 = 2'd3
  } credit_size_e;

  // Cell types on a link
  typedef enum logic [3:0] {
    CELL_IDLE       = 4'd0,
    CELL_UNICAST    = 4'd1,
    CELL_MULTICAST  = 4'd2,
    CELL_CONTROL    = 4'd3,
    CELL_REACH      = 4'd4,
    CELL_MC_CONTROL = 4'd5
  } cell_type_e;

  // Multicast group that the planes replicate to every adapter
  localparam logic [MCGROUP_W-1:0] MC_GROUP_ALL = '1;

  // Control message types
  typedef enum logic [3:0] {
    MSG_NONE        = 4'd0,
    MSG_GRANT       = 4'd1,
    MSG_FLOW_STATUS = 4'd2,
    MSG_MC_PAUSE    = 4'd3,
    MSG_RESTART     = 4'd4,
    MSG_PERMIT_ASK  = 4'd5,
    MSG_PERMIT_GIVE = 4'd6,
    MSG_MC_DONE     = 4'd7,
    MSG_PERMIT_FREE = 4'd8
  } msg_type_e;

  // Cell header beat, most significant field first
  typedef struct packed {
    cell_type_e              cell_type;
    logic                    xoff;
    logic [ADAPTER_W-1:0]    src_adapter;
    logic [ADAPTER_W-1:0]    dst_adapter;
    logic [FPORT_W-1:0]      dst_port;
    logic [LANE_W-1:0]       dst_lane;
    logic [CLASS_W-1:0]      tclass;
    logic [MCGROUP_W-1:0]    mc_group;
    logic [SEQ_W-1:0]        seq;
    logic [SEQ_W-1:0]        packet_seq;
    logic [CELL_INDEX_W-1:0] cell_index;
    logic                    first;
    logic                    last;
    logic [CELL_LEN_W-1:0]   length;
    logic [HEADER_RESERVED_W-1:0] reserved;
    logic [15:0]             hec;
  } cell_header_t;

  // Control message, one payload beat of a control cell
  typedef struct packed {
    msg_type_e            msg_type;
    logic [FPORT_W-1:0]   port;
    logic [CLASS_W-1:0]   tclass;
    logic [TOTAL_W-1:0]   total0;
    logic [TOTAL_W-1:0]   total1;
    logic [TOTAL_W-1:0]   total2;
    logic [TOTAL_W-1:0]   total3;
    logic [MESSAGE_RESERVED_W-1:0] reserved;
  } message_t;

  // Restart message, laid over a message beat
  typedef struct packed {
    msg_type_e              msg_type;
    logic [FPORT_W+CLASS_W-1:0] flow;
    logic [RESTART_W-1:0]   number;
    logic [RESTART_W-1:0]   held_number;
    logic                   held_valid;
    logic                   answer;
    logic [RESTART_RESERVED_W-1:0] reserved;
  } restart_message_t;

  // Permit message, laid over a message beat
  typedef struct packed {
    msg_type_e            msg_type;
    logic [CLASS_W-1:0]   tclass;
    logic [SEQ_W-1:0]     packet_seq;
    logic [PERMIT_ID_W-1:0] permit;
    logic [GENERATION_W-1:0] generation;
    logic [PERMIT_RESERVED_W-1:0] reserved;
  } permit_message_t;

  // Message with the adapter at the other end
  typedef struct packed {
    logic [ADAPTER_W-1:0] peer;
    message_t             message;
  } peer_message_t;

  // Host receive sideband
  typedef struct packed {
    logic [HRX_RESERVED_W-1:0] reserved;
    logic                 error;
    logic [MCGROUP_W-1:0] mc_group;
    logic                 multicast;
    logic [CLASS_W-1:0]   tclass;
    logic [FPORT_W-1:0]   dst_port;
  } hrx_user_t;

  // Host transmit sideband
  typedef struct packed {
    logic [HTX_RESERVED_W-1:0] reserved;
    logic                 multicast;
    logic [ADAPTER_W-1:0] src_adapter;
    logic [CLASS_W-1:0]   tclass;
  } htx_user_t;

  // Port map entry
  typedef struct packed {
    logic                 valid;
    logic [ADAPTER_W-1:0] adapter;
    logic [LANE_W-1:0]    lane;
  } port_map_t;

  // Packet handed from host receive to the buffer manager
  typedef enum logic [2:0] {
    DROP_NONE   = 3'd0,
    DROP_LENGTH = 3'd1,
    DROP_PORT   = 3'd2,
    DROP_CLASS  = 3'd3,
    DROP_GROUP  = 3'd4,
    DROP_ERROR  = 3'd5,
    DROP_BUFFER = 3'd6
  } drop_reason_e;

  typedef struct packed {
    drop_reason_e            drop;
    logic [ISLOT_W-1:0]      head;
    logic [ISLOT_W-1:0]      tail;
    logic [CELL_INDEX_W:0]   cells;
    logic [PKT_LEN_W-1:0]    bytes;
    logic [FPORT_W-1:0]      dst_port;
    logic [ADAPTER_W-1:0]    dst_adapter;
    logic [LANE_W-1:0]       dst_lane;
    logic [CLASS_W-1:0]      tclass;
    logic [LANE_W-1:0]       src_lane;
    logic                    multicast;
    logic [MCGROUP_W-1:0]    mc_group;
  } ingress_packet_t;

  // Cell read from the ingress buffer toward the sprayer
  typedef struct packed {
    logic [IQUEUE_W-1:0]     queue_id;
    logic [PKT_LEN_W-1:0]    packet_bytes;
    logic [CELL_INDEX_W-1:0] cell_index;
    logic                    first;
    logic                    last;
    logic [CELL_LEN_W-1:0]   length;
    logic [FPORT_W-1:0]      dst_port;
    logic [ADAPTER_W-1:0]    dst_adapter;
    logic [LANE_W-1:0]       dst_lane;
    logic [CLASS_W-1:0]      tclass;
    logic                    multicast;
    logic [MCGROUP_W-1:0]    mc_group;
  } ingress_cell_t;

  // Cell admitted to the egress buffer
  typedef struct packed {
    logic [ESLOT_W-1:0]      slot;
    logic [LINK_ID_W-1:0]    link;
    logic [ADAPTER_W-1:0]    src_adapter;
    logic [LANE_W-1:0]       dst_lane;
    logic [CLASS_W-1:0]      tclass;
    logic                    multicast;
    logic [MCGROUP_W-1:0]    mc_group;
    logic [SEQ_W-1:0]        seq;
    logic [SEQ_W-1:0]        packet_seq;
    logic [CELL_INDEX_W-1:0] cell_index;
    logic                    first;
    logic                    last;
    logic [CELL_LEN_W-1:0]   length;
  } egress_cell_t;

  // Reassembled packet toward the output queues
  typedef struct packed {
    logic [ESLOT_W-1:0]      head;
    logic [ESLOT_W-1:0]      tail;
    logic [CELL_INDEX_W:0]   cells;
    logic [PKT_LEN_W-1:0]    bytes;
    logic [ADAPTER_W-1:0]    src_adapter;
    logic [LANE_W-1:0]       dst_lane;
    logic [CLASS_W-1:0]      tclass;
    logic                    multicast;
    logic [MCGROUP_W-1:0]    mc_group;
  } egress_packet_t;

  // Configuration registers read by the datapath
  typedef struct packed {
    logic                     run;
    logic [ADAPTER_W-1:0]     adapter_id;
    logic [7:0]               restart_number;
    logic [NUM_ADAPTERS-1:0]  active_adapters;
    logic [6:0]               breakout;
    logic [NUM_LANES-1:0]     lane_enable;
    logic [3:0]               num_classes;
    cell_size_e               cell_size;
    credit_size_e             credit_size;
    logic [PKT_LEN_W-1:0]     max_packet;
    logic [NUM_PLANES-1:0]    plane_enable;
    logic [NUM_LINKS-1:0]     link_enable;
    logic [NUM_CLASSES-1:0]   lossless;

    // Ingress scheduling
    logic [NUM_CLASSES-1:0]   ing_class_strict;
    logic [NUM_CLASSES*8-1:0] ing_class_weight;
    logic [7:0]               ing_unicast_weight;
    logic [7:0]               ing_multicast_weight;
    logic [7:0]               ing_burst;
    logic [19:0]              dsp_hold_down;
    logic [23:0]              dsp_flush_hold;

    // Ingress admission
    logic [3:0]               ing_voq_shift;
    logic [3:0]               ing_class_shift;
    logic [ICOUNT_W-1:0]      ing_xoff_level;
    logic [ICOUNT_W-1:0]      ing_xon_level;
    logic                     ing_admit_enable;
    logic [ICOUNT_W-1:0]      ing_admit_minimum;
    logic [ICOUNT_W-1:0]      ing_headroom;
    logic [ICOUNT_W-1:0]      ing_reserve;
    logic [ICOUNT_W-1:0]      ing_shared_xoff;
    logic [ICOUNT_W-1:0]      ing_shared_xon;
    logic [2*NUM_CLASSES-1:0] ing_class_scale;

    // Credit accounting
    logic [BALANCE_W-1:0]     vca_balance_limit;
    logic [15:0]              vca_status_step;
    logic [15:0]              vca_aging_time;
    logic [15:0]              vca_refresh_time;

    // Links and health
    logic [11:0]              lnk_idle_interval;
    logic [7:0]               lnk_xoff_level;
    logic [7:0]               lnk_xon_level;
    logic [5:0]               lnk_pack_wait;
    logic [19:0]              hlt_reach_timeout;
    logic [19:0]              hlt_return_hold;
    logic [19:0]              hlt_error_window;
    logic [7:0]               hlt_error_threshold;
    logic [15:0]              lnk_pause_refresh;
    logic [15:0]              lnk_pause_expiry;
    logic                     restart_enable;
    logic [15:0]              restart_refresh;
    logic [ADAPTER_W-1:0]     restart_peer;
    logic [15:0]              restart_limit;

    // Reorder and reassembly
    logic [15:0]              ero_skew_timeout;
    logic [19:0]              ero_reassembly_timeout;
    logic [15:0]              ero_stop_limit;

    // Credit scheduler
    logic [NUM_LANES-1:0]     ecs_port_strict;
    logic [NUM_LANES*12-1:0]  ecs_port_quantum;
    logic [NUM_CLASSES-1:0]   ecs_class_strict;
    logic [NUM_CLASSES*12-1:0] ecs_class_quantum;
    logic [11:0]              ecs_source_quantum;
    logic [15:0]              ecs_flow_quota;
    logic [ECOUNT_W-1:0]      ecs_queue_threshold;
    logic [ECOUNT_W-1:0]      ecs_slow_threshold;
    logic [ECOUNT_W-1:0]      ecs_stop_threshold;
    logic [7:0]               ecs_overspeed;
    logic [NUM_LANES*12-1:0]  ecs_port_rate;
    logic [NUM_ADAPTERS*12-1:0] ecs_source_weight;
    logic [NUM_ADAPTERS-1:0]  ecs_source_strict;
    logic [4:0]               ecs_link_slow;
    logic [4:0]               ecs_link_stop;

    // Port scheduler
    logic [NUM_CLASSES-1:0]   eps_class_strict;
    logic [NUM_CLASSES*8-1:0] eps_class_weight;

    // Egress multicast admission
    logic [ECOUNT_W-1:0]      eoq_mc_drop_threshold;
    logic [ECOUNT_W-1:0]      eoq_mc_congestion_threshold;

    // Lossless multicast permits
    logic                     mc_permit_enable;
    logic [ADAPTER_W-1:0]     mc_permit_home;
    logic [PERMIT_POOL_W-1:0] mc_permit_pool;
    logic                     mc_permit_no_wait;
    logic [7:0]               mcp_unbound_hold;
    logic [7:0]               mcp_send_limit;
    logic [15:0]              mcp_lease;
    logic [15:0]              mcp_home_lease;
  } config_t;


  // Event pulses counted by the register block
  typedef struct packed {
    logic drop_buffer;
    logic drop_error;
    logic drop_group;
    logic drop_class;
    logic drop_port;
    logic drop_length;
    logic packet_in;
  } hrx_events_t;

  typedef struct packed {
    logic packet_flushed;
    logic drop_headroom;
    logic drop_class_limit;
    logic drop_voq_limit;
    logic packet_discarded;
    logic packet_enqueued;
  } ibm_events_t;

  typedef struct packed {
    logic queue_restarted;
    logic flush_charged;
    logic echo_wait;
    logic topup;
    logic status_refresh;
    logic credit_aged;
    logic status_out;
    logic credit_clamped;
    logic grant_stale;
    logic grant_in;
  } vca_events_t;

  typedef struct packed {
    logic flush;
    logic mc_dropped;
    logic message_out;
    logic packet_out;
    logic cell_out;
  } dsp_events_t;

  typedef struct packed {
    logic epoch_message;
    logic epoch_cell;
    logic cell_overflow;
    logic cell_flushed;
    logic message_dropped;
    logic cell_misrouted;
    logic crc_error;
    logic hec_error;
    logic cell_in;
    logic cell_out;
  } lnk_events_t;

  typedef struct packed {
    logic [NUM_LINKS-1:0] link_up;
    logic [NUM_LINKS-1:0] link_down;
  } hlt_events_t;

  typedef struct packed {
    logic [ADAPTER_W-1:0] timeout_adapter;
    logic restart_timeout;
    logic restart_out;
    logic restart_stale;
    logic restart_new;
    logic restart_in;
  } rst_events_t;

  // Link state shown to software
  typedef struct packed {
    logic [NUM_LINKS-1:0] drained;
    logic [NUM_LINKS-1:0] in_service;
  } hlt_status_t;

  typedef struct packed {
    logic window_overrun;
    logic packet_dropped;
    logic cell_skipped;
    logic cell_late;
  } ero_events_t;

  typedef struct packed {
    logic stall_cycle;
    logic packet_enqueued;
    logic cell_admitted;
  } eoq_events_t;

  typedef struct packed {
    logic status_stale;
    logic status_in;
    logic grant_out;
  } ecs_events_t;

  typedef struct packed {
    logic packet_dropped;
    logic packet_out;
  } eps_events_t;

  typedef struct packed {
    logic cut;
    logic taken_back;
    logic expired;
    logic unmatched;
    logic given;
  } mcp_events_t;

  // Permit state for the register block
  typedef struct packed {
    logic                                      reset_wait;
    logic [NUM_CLASSES-1:0][PERMIT_POOL_W-1:0] free;
  } mcp_status_t;

  // Host bus beat seen by the statistics
  typedef struct packed {
    logic                  beat;
    logic [LANE_W-1:0]     lane;
    logic [CLASS_W-1:0]    tclass;
    logic [HOST_BYTES-1:0] keep;
    logic                  last;
  } host_tap_t;

  // Cell size in bytes
  function automatic logic [CELL_LEN_W-1:0] cell_bytes(cell_size_e size);
    case (size)
      CELL_SIZE_192: cell_bytes = CELL_LEN_W'(192);
      CELL_SIZE_256: cell_bytes = CELL_LEN_W'(256);
      default:       cell_bytes = CELL_LEN_W'(128);
    endcase
  endfunction

  // Credit size in bytes
  function automatic logic [12:0] credit_bytes(credit_size_e size);
    credit_bytes = 13'd512 << size;
  endfunction

  // First lane of the port that owns a lane, from the breakout tree
  function automatic logic [LANE_W-1:0] port_of_lane(logic [6:0] breakout, logic [LANE_W-1:0] lane);
    if (!breakout[0]) port_of_lane = '0;
    else if (!breakout[1+lane[2]]) port_of_lane = {lane[2], 2'b00};
    else if (!breakout[3+lane[2:1]]) port_of_lane = {lane[2:1], 1'b0};
    else port_of_lane = lane;
  endfunction

  // Lanes in the port that owns a lane, as a power of two
  // The lowest lane bit never changes the width of its port
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] port_width_log2(logic [6:0] breakout, logic [LANE_W-1:0] lane);
    if (!breakout[0]) port_width_log2 = 2'd3;
    else if (!breakout[1+lane[2]]) port_width_log2 = 2'd2;
    else if (!breakout[3+lane[2:1]]) port_width_log2 = 2'd1;
    else port_width_log2 = 2'd0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Flow number at the egress
  function automatic logic [FLOW_W-1:0] flow_index(logic [LANE_W-1:0] lane, logic [CLASS_W-1:0] tclass,
                                                   logic [ADAPTER_W-1:0] source);
    flow_index = {lane, tclass, source};
  endfunction

  // Unicast queue number at the ingress
  function automatic logic [IQUEUE_W-1:0] voq_index(logic [FPORT_W-1:0] port, logic [CLASS_W-1:0] tclass);
    voq_index = {1'b0, port, tclass};
  endfunction

  // Multicast queue number at the ingress
  function automatic logic [IQUEUE_W-1:0] mcq_index(logic [CLASS_W-1:0] tclass);
    mcq_index = IQUEUE_W'(NUM_VOQS) + IQUEUE_W'(tclass);
  endfunction

  // Running-total comparison, true when a is ahead of b within half the range
  function automatic logic total_ahead(logic [TOTAL_W-1:0] a, logic [TOTAL_W-1:0] b);
    logic [TOTAL_W-1:0] difference;
    difference  = a - b;
    total_ahead = (difference != '0) && !difference[TOTAL_W-1];
  endfunction

  // HEC-16 over header bytes 2 to 15, CCITT polynomial, initial value all ones
  function automatic logic [15:0] header_hec(logic [LINK_W-1:0] beat);
    logic [15:0] crc;
    crc = 16'hffff;
    for (int byte_index = 2; byte_index < LINK_BYTES; byte_index++) begin
      crc = crc ^ {beat[8*byte_index+:8], 8'h00};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    header_hec = crc;
  endfunction

  // CRC-32 update over one link beat, reflected as in zlib, state kept inverted
  function automatic logic [31:0] crc32_beat(logic [31:0] state, logic [LINK_W-1:0] beat,
                                             logic [LINK_BYTES-1:0] byte_enable);
    logic [31:0] crc;
    crc = state;
    for (int byte_index = 0; byte_index < LINK_BYTES; byte_index++) begin
      if (byte_enable[byte_index]) begin
        crc = crc ^ {24'h0, beat[8*byte_index+:8]};
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'hedb88320) : (crc >> 1);
        end
      end
    end
    crc32_beat = crc;
  endfunction

  localparam logic [31:0] CRC32_INIT = 32'hffff_ffff;

endpackage

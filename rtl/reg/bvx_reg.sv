// Registers, statistics and interrupts

module bvx_reg
  import bvx_pkg::*;
  import bvx_ecs_pkg::SLOTS_W;
  import bvx_ecs_pkg::packet_slots;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic [APB_ADDR_W-1:0]        paddr,
  input  logic                         psel,
  input  logic                         penable,
  input  logic                         pwrite,
  input  logic [APB_DATA_W-1:0]        pwdata,
  input  logic [APB_DATA_W/8-1:0]      pstrb,
  output logic [APB_DATA_W-1:0]        prdata,
  output logic                         pready,
  output logic                         pslverr,
  output logic                         irq,
  output config_t                      cfg,
  input  logic                         ibm_init_done,
  input  logic                         eoq_init_done,
  bvx_table_if.owner                   port_map,
  bvx_table_if.owner                   mc_adapter_table,
  bvx_table_if.owner                   mc_lane_table,
  bvx_table_if.reader                  source_stats,
  output logic [NUM_MC_GROUPS-1:0]     mc_group_valid,
  input  hrx_events_t                  hrx_events,
  input  ibm_events_t                  ibm_events,
  input  vca_events_t                  vca_events,
  input  dsp_events_t                  dsp_events,
  input  lnk_events_t [NUM_LINKS-1:0]  lnk_events,
  input  logic                         merge_dropped,
  input  hlt_events_t                  hlt_events,
  input  hlt_status_t                  hlt_status,
  input  rst_events_t                  rst_events,
  input  logic [RESTART_STATE_W-1:0]   restart_peer_state,
  input  ero_events_t                  ero_events,
  input  eoq_events_t                  eoq_events,
  input  ecs_events_t                  ecs_events,
  input  eps_events_t                  eps_events,
  input  mcp_events_t                  mcp_events,
  input  mcp_status_t                  mcp_status,
  input  host_tap_t                    hrx_tap,
  input  host_tap_t                    htx_tap,
  input  logic [ECOUNT_W-1:0]          egress_slots,
  input  logic [NUM_LANES-1:0]         egress_lanes_busy,
  input  logic [ICOUNT_W-1:0]          ingress_slots
);

  localparam logic [31:0] BLOCK_ID = 32'h4256_5801;
  localparam int unsigned INIT_W = $clog2(INIT_CYCLES + 1);
  localparam int unsigned GLOBAL_COUNTERS = 51;
  localparam int unsigned LINK_COUNTERS = 11;
  localparam int unsigned LINK_STRIDE = 16;
  localparam int unsigned NUM_COUNTERS = GLOBAL_COUNTERS + NUM_LINKS * LINK_COUNTERS;
  localparam int unsigned COUNTER_ID_W = $clog2(NUM_COUNTERS);
  localparam int unsigned PORT_MAP_W = $bits(port_map_t);
  localparam int unsigned ADAPTER_WORDS = NUM_ADAPTERS / 32;
  localparam int unsigned MAP_ADAPTER_BIT = 3;
  localparam int unsigned MAP_VALID_BIT = 10;

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADAPTER = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CELL_CONFIG = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_BREAKOUT = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOSSLESS = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_LINK_ENABLE = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE0 = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE1 = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE2 = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE3 = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_SCHED = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_WEIGHT0 = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_WEIGHT1 = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_ADMIT = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_XOFF = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_VCA_LIMIT = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] ADDR_VCA_STEP = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] ADDR_VCA_TIMERS = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] ADDR_LNK_CONFIG = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] ADDR_LNK_XOFF = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] ADDR_HLT_REACH = 16'h005C;
  localparam logic [APB_ADDR_W-1:0] ADDR_HLT_RETURN = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERO_SKEW = 16'h0064;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERO_REASSEMBLY = 16'h0068;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERO_STOP_LIMIT = 16'h00BC;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_SCHED = 16'h006C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_PORT_QUANTUM = 16'h0070;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_CLASS_QUANTUM = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_FLOW_QUOTA = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_QUEUE_THRESHOLD = 16'h0094;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_SLOW_THRESHOLD = 16'h0098;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_STOP_THRESHOLD = 16'h009C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_OVERSPEED = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_PORT_RATE = 16'h01C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_SOURCE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECS_LINK_THROTTLE = 16'h01D0;
  localparam logic [APB_ADDR_W-1:0] ADDR_MC_PERMIT = 16'h01D4;
  localparam logic [APB_ADDR_W-1:0] ADDR_MCP_SOURCE_TIMES = 16'h01D8;
  localparam logic [APB_ADDR_W-1:0] ADDR_MCP_HOME_LEASE = 16'h01DC;
  localparam logic [APB_ADDR_W-1:0] ADDR_MCP_FREE = 16'h01E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_MCP_STATUS = 16'h01E4;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPS_STRICT = 16'h00A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPS_WEIGHT0 = 16'h00A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPS_WEIGHT1 = 16'h00AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_LIMITS = 16'h00B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_HEADROOM = 16'h00B4;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_RESERVE = 16'h00B8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_SHARED_XOFF = 16'h00E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_MC_ADAPTERS = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] ADDR_MC_LANES = 16'h0110;
  localparam logic [APB_ADDR_W-1:0] ADDR_MC_WRITE = 16'h0114;
  localparam logic [APB_ADDR_W-1:0] ADDR_HLT_ERROR = 16'h0180;
  localparam logic [APB_ADDR_W-1:0] ADDR_LINK_STATUS = 16'h0184;
  localparam logic [APB_ADDR_W-1:0] ADDR_EOQ_MC_ADMIT = 16'h01A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_MC_PAUSE = 16'h0188;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESTART_CONFIG = 16'h018C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESTART_PEER = 16'h0190;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESTART_PEER_STATE = 16'h0194;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESTART_LIMIT = 16'h0198;
  localparam logic [APB_ADDR_W-1:0] ADDR_DSP_HOLD_DOWN = 16'h01B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_DSP_FLUSH_HOLD = 16'h01B4;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h00C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h00C4;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_FIRST = 16'h00C8;
  localparam logic [APB_ADDR_W-1:0] ADDR_GLOBAL_COUNTERS = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] ADDR_LINK_COUNTERS = 16'h1100;
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_MAP_BASE = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOST_STATS = 16'h3000;
  localparam logic [APB_ADDR_W-1:0] ADDR_SOURCE_STATS = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] ADDR_EGR_OCCUPANCY = 16'h00D0;
  localparam logic [APB_ADDR_W-1:0] ADDR_EGR_HIGH_WATER = 16'h00D4;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_OCCUPANCY = 16'h00D8;
  localparam logic [APB_ADDR_W-1:0] ADDR_ING_HIGH_WATER = 16'h00DC;
  localparam logic [APB_ADDR_W-1:0] ADDR_EGR_LANE_BUSY = 16'h00E4;

  localparam int unsigned IRQ_BITS = 13;
  localparam int unsigned CAUSE_W = $clog2(IRQ_BITS);

  // Initialization
  logic [INIT_W-1:0] init_count;
  logic              run;
  logic              apb_open;

  // APB phases
  logic              setup_phase;
  logic              access_phase;
  logic              write_access;
  logic [31:0]       read_data;
  logic [31:0]       read_data_next;

  // Register storage
  logic [ADAPTER_W-1:0]     adapter_id;
  logic [7:0]               restart_number;
  logic                     restart_enable;
  logic [15:0]              restart_refresh;
  logic [ADAPTER_W-1:0]     restart_peer;
  logic [15:0]              restart_limit;
  logic [1:0]               cell_size_code;
  logic [1:0]               credit_size_code;
  logic [3:0]               num_classes;
  logic [PKT_LEN_W-1:0]     max_packet;
  logic [6:0]               breakout;
  logic [NUM_LANES-1:0]     lane_enable;
  logic [NUM_CLASSES-1:0]   lossless;
  logic [NUM_LINKS-1:0]     link_enable;
  logic [NUM_PLANES-1:0]    plane_enable;
  logic [ADAPTER_WORDS-1:0][31:0] active_adapters;
  logic [31:0]              ing_sched;
  logic [1:0][31:0]         ing_class_weight;
  logic [7:0]               ing_admit;
  logic [31:0]              ing_xoff;
  logic [31:0]              ing_limits;
  logic [ICOUNT_W-1:0]      ing_headroom;
  logic [ICOUNT_W-1:0]      ing_reserve;
  logic [31:0]              ing_shared_xoff;
  logic [BALANCE_W-1:0]     vca_limit;
  logic [15:0]              vca_step;
  logic [31:0]              vca_timers;
  logic [11:0]              lnk_idle_interval;
  logic [5:0]               lnk_pack_wait;
  logic [15:0]              lnk_xoff;
  logic [19:0]              hlt_reach_timeout;
  logic [19:0]              hlt_return_hold;
  logic [31:0]              hlt_error;
  logic [31:0]              mc_pause;
  logic [19:0]              dsp_hold_down;
  logic [23:0]              dsp_flush_hold;
  logic [15:0]              ero_skew;
  logic [19:0]              ero_reassembly;
  logic [15:0]              ero_stop_limit;
  logic [27:0]              ecs_sched;
  logic [3:0][27:0]         ecs_port_quantum;
  logic [3:0][27:0]         ecs_class_quantum;
  logic [15:0]              ecs_flow_quota;
  logic [ECOUNT_W-1:0]      ecs_queue_threshold;
  logic [ECOUNT_W-1:0]      ecs_slow_threshold;
  logic [ECOUNT_W-1:0]      ecs_stop_threshold;
  logic [7:0]               ecs_overspeed;
  logic [3:0][27:0]         ecs_port_rate;
  logic [NUM_ADAPTERS-1:0][12:0] ecs_source;
  logic                     ecs_source_selected;
  logic [12:0]              ecs_link_throttle;
  logic [20:0]              mc_permit;
  logic [31:0]              mcp_source_times;
  logic [15:0]              mcp_home_lease;
  logic [7:0]               eps_strict;
  logic [1:0][31:0]         eps_class_weight;
  logic [ECOUNT_W-1:0]      eoq_mc_drop;
  logic [ECOUNT_W-1:0]      eoq_mc_congestion;
  logic [IRQ_BITS-1:0]      irq_status;
  logic [ADAPTER_WORDS-1:0][31:0] mc_adapters;
  logic [NUM_LANES-1:0]     mc_lanes;
  logic                     mc_write;
  logic [ECOUNT_W-1:0]      egress_high_water;
  logic [ICOUNT_W-1:0]      ingress_high_water;
  logic [IRQ_BITS-1:0]      irq_enable;

  // Counters
  logic [NUM_COUNTERS-1:0]        counter_event;
  logic [NUM_COUNTERS-1:0]        counter_event_q;
  logic [NUM_COUNTERS-1:0]        counter_count;
  logic [NUM_COUNTERS-1:0][31:0]  counters;
  logic [IRQ_BITS-1:0]            irq_event;
  logic [NUM_LINKS-1:0]           link_error;
  logic [NUM_LINKS-1:0]           link_misrouted;
  logic [NUM_LINKS-1:0]           link_message_dropped;
  logic                           first_valid;
  logic [CAUSE_W-1:0]             first_cause;
  logic [LINK_ID_W-1:0]           first_link;
  logic [ADAPTER_W-1:0]           first_adapter;
  logic [CAUSE_W-1:0]             event_cause;
  logic [LINK_ID_W-1:0]           event_link;
  logic [ADAPTER_W-1:0]           event_adapter;

  // Port map copies
  logic                    map_clear;
  logic                    map_write;
  logic [FPORT_W-1:0]      map_write_address;
  logic [PORT_MAP_W-1:0]   map_write_data;
  logic                    map_read;
  logic [PORT_MAP_W-1:0]   map_read_data;
  logic                    map_selected;
  port_map_t               map_read_entry;
  logic [31:0]             map_read_word;
  logic [APB_ADDR_W-1:0]   link_counter_offset;

  // Host statistics
  logic                    stats_selected;
  logic                    stats_transmit;
  logic [1:0][2*STAT_W-1:0] stats_entry;
  logic [2*STAT_W-1:0]     stats_read_entry;
  logic [STAT_W-1:0]       stats_counter;
  logic [31:0]             stats_word;
  logic [31:0]             stats_snapshot;
  logic                    source_selected;

  // Count initialization cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_count <= '0;
      run        <= 1'b0;
    end else if (!run) begin
      init_count <= init_count + 1'b1;
      run        <= (init_count == INIT_W'(INIT_CYCLES - 1));
    end
  end

  // Clear the port map during initialization, because the RAM has no reset and every entry
  // must read as invalid until software writes it
  assign map_clear = !run && (init_count < INIT_W'(NUM_FPORTS));

  // Decode APB phases
  assign setup_phase  = psel && !penable;
  assign access_phase = psel && penable;
  assign apb_open     = run && rst_n;
  assign write_access = access_phase && pwrite && apb_open && (pstrb == '1);
  assign pready       = 1'b1;
  assign pslverr      = access_phase && !apb_open;
  assign prdata       = !(access_phase && apb_open) ? '0
                        : map_selected ? map_read_word
                        : (stats_selected || source_selected) ? stats_word
                        : read_data;

  // Write configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adapter_id          <= '0;
      restart_number      <= '0;
      restart_enable      <= 1'b0;
      restart_refresh     <= 16'h1000;
      restart_peer        <= '0;
      restart_limit       <= 16'h1000;
      cell_size_code      <= CELL_SIZE_256;
      credit_size_code    <= CREDIT_1024;
      num_classes         <= 4'd8;
      max_packet          <= PKT_LEN_W'(MAX_PACKET);
      breakout            <= '0;
      lane_enable         <= '0;
      lossless            <= '0;
      link_enable         <= '0;
      plane_enable        <= '0;
      active_adapters     <= '0;
      ing_sched           <= 32'h1001_0100;
      ing_class_weight    <= {2{32'h0101_0101}};
      ing_admit           <= 8'h12;
      ing_xoff            <= {16'(ING_SLOTS * 5 / 8), 16'(ING_SLOTS * 3 / 4)};
      ing_limits          <= '0;
      ing_headroom        <= ICOUNT_W'(1024);
      ing_reserve         <= ICOUNT_W'(1024);
      ing_shared_xoff     <= 32'h0840_0440;
      vca_limit           <= BALANCE_W'(16384);
      vca_step            <= 16'd1024;
      vca_timers          <= 32'h2000_1000;
      lnk_idle_interval   <= 12'd256;
      lnk_pack_wait       <= 6'd8;
      lnk_xoff            <= 16'h3028;
      hlt_reach_timeout   <= 20'h10000;
      hlt_return_hold     <= 20'h00400;
      hlt_error           <= 32'h2001_0000;
      mc_pause            <= 32'h1000_0400;
      dsp_hold_down       <= 20'h10000;
      dsp_flush_hold      <= '0;
      ero_skew            <= 16'h0800;
      ero_reassembly      <= 20'h10000;
      ero_stop_limit      <= 16'hffff;
      ecs_sched           <= 28'h400_0000;
      ecs_port_quantum    <= {4{28'h400_0400}};
      ecs_class_quantum   <= {4{28'h400_0400}};
      ecs_flow_quota      <= 16'h4000;
      ecs_queue_threshold <= ECOUNT_W'(EGR_SLOTS / 4);
      ecs_slow_threshold  <= ECOUNT_W'(EGR_SLOTS * 3 / 4);
      ecs_stop_threshold  <= ECOUNT_W'(EGR_SLOTS * 15 / 16);
      ecs_overspeed       <= 8'd16;
      ecs_port_rate       <= '0;
      ecs_source          <= '0;
      ecs_link_throttle   <= 13'h0101;
      mc_permit           <= 21'h04_0000;
      mcp_source_times    <= 32'h0180_4040;
      mcp_home_lease      <= 16'h0240;
      eps_strict          <= '0;
      eps_class_weight    <= {2{32'h0101_0101}};
      eoq_mc_drop         <= ECOUNT_W'(EGR_SLOTS);
      eoq_mc_congestion   <= ECOUNT_W'(EGR_SLOTS);
      irq_enable          <= '0;
      mc_adapters         <= '0;
      mc_lanes            <= '0;
    end else if (write_access) begin
      case (paddr)
        ADDR_ADAPTER: begin
          adapter_id     <= pwdata[ADAPTER_W-1:0];
          restart_number <= pwdata[15:8];
        end
        ADDR_CELL_CONFIG: begin
          cell_size_code   <= pwdata[1:0];
          credit_size_code <= pwdata[3:2];
          num_classes      <= pwdata[7:4];
          max_packet       <= pwdata[16+:PKT_LEN_W];
        end
        ADDR_BREAKOUT: begin
          breakout    <= pwdata[6:0];
          lane_enable <= pwdata[15:8];
        end
        ADDR_LOSSLESS: lossless <= pwdata[7:0];
        ADDR_LINK_ENABLE: begin
          link_enable  <= pwdata[NUM_LINKS-1:0];
          plane_enable <= pwdata[16+:NUM_PLANES];
        end
        ADDR_ACTIVE0, ADDR_ACTIVE1, ADDR_ACTIVE2, ADDR_ACTIVE3: begin
          for (int word = 0; word < ADAPTER_WORDS; word++) begin
            if (paddr[3:2] == 2'(word)) active_adapters[word] <= pwdata;
          end
        end
        ADDR_ING_SCHED: ing_sched <= pwdata;
        ADDR_ING_WEIGHT0: ing_class_weight[0] <= pwdata;
        ADDR_ING_WEIGHT1: ing_class_weight[1] <= pwdata;
        ADDR_ING_ADMIT: ing_admit <= pwdata[7:0];
        ADDR_ING_XOFF: ing_xoff <= pwdata & 32'h7fff_7fff;
        ADDR_ING_LIMITS: ing_limits <= pwdata;
        ADDR_ING_HEADROOM: ing_headroom <= pwdata[ICOUNT_W-1:0];
        ADDR_ING_RESERVE: ing_reserve <= pwdata[ICOUNT_W-1:0];
        ADDR_ING_SHARED_XOFF: ing_shared_xoff <= pwdata & 32'h7fff_7fff;
        ADDR_VCA_LIMIT: vca_limit <= pwdata[BALANCE_W-1:0];
        ADDR_VCA_STEP: vca_step <= pwdata[15:0];
        ADDR_VCA_TIMERS: vca_timers <= pwdata;
        ADDR_LNK_CONFIG: begin
          lnk_idle_interval <= pwdata[11:0];
          lnk_pack_wait     <= pwdata[21:16];
        end
        ADDR_LNK_XOFF: lnk_xoff <= pwdata[15:0];
        ADDR_HLT_REACH: hlt_reach_timeout <= pwdata[19:0];
        ADDR_HLT_RETURN: hlt_return_hold <= pwdata[19:0];
        ADDR_HLT_ERROR: hlt_error <= pwdata & 32'hff0f_ffff;
        ADDR_MC_PAUSE: mc_pause <= pwdata;
        ADDR_RESTART_CONFIG: begin
          restart_enable  <= pwdata[0];
          restart_refresh <= pwdata[31:16];
        end
        ADDR_RESTART_PEER: restart_peer <= pwdata[ADAPTER_W-1:0];
        ADDR_RESTART_LIMIT: restart_limit <= pwdata[15:0];
        ADDR_DSP_HOLD_DOWN: dsp_hold_down <= pwdata[19:0];
        ADDR_DSP_FLUSH_HOLD: dsp_flush_hold <= pwdata[23:0];
        ADDR_ERO_SKEW: ero_skew <= pwdata[15:0];
        ADDR_ERO_REASSEMBLY: ero_reassembly <= pwdata[19:0];
        ADDR_ERO_STOP_LIMIT: ero_stop_limit <= pwdata[15:0];
        ADDR_ECS_SCHED: ecs_sched <= pwdata[27:0];
        ADDR_ECS_PORT_QUANTUM + 16'h0: ecs_port_quantum[0] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_PORT_QUANTUM + 16'h4: ecs_port_quantum[1] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_PORT_QUANTUM + 16'h8: ecs_port_quantum[2] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_PORT_QUANTUM + 16'hC: ecs_port_quantum[3] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_CLASS_QUANTUM + 16'h0: ecs_class_quantum[0] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_CLASS_QUANTUM + 16'h4: ecs_class_quantum[1] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_CLASS_QUANTUM + 16'h8: ecs_class_quantum[2] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_CLASS_QUANTUM + 16'hC: ecs_class_quantum[3] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_FLOW_QUOTA: ecs_flow_quota <= pwdata[15:0];
        ADDR_ECS_QUEUE_THRESHOLD: ecs_queue_threshold <= pwdata[ECOUNT_W-1:0];
        ADDR_ECS_SLOW_THRESHOLD: ecs_slow_threshold <= pwdata[ECOUNT_W-1:0];
        ADDR_ECS_STOP_THRESHOLD: ecs_stop_threshold <= pwdata[ECOUNT_W-1:0];
        ADDR_ECS_OVERSPEED: ecs_overspeed <= pwdata[7:0];
        ADDR_ECS_PORT_RATE + 16'h0: ecs_port_rate[0] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_PORT_RATE + 16'h4: ecs_port_rate[1] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_PORT_RATE + 16'h8: ecs_port_rate[2] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_PORT_RATE + 16'hC: ecs_port_rate[3] <= pwdata[27:0] & 28'hfff_0fff;
        ADDR_ECS_LINK_THROTTLE: ecs_link_throttle <= pwdata[12:0] & 13'h1f1f;
        ADDR_MC_PERMIT: mc_permit <= pwdata[20:0] & 21'h1f_7f01;
        ADDR_MCP_SOURCE_TIMES: mcp_source_times <= pwdata;
        ADDR_MCP_HOME_LEASE: mcp_home_lease <= pwdata[15:0];
        ADDR_EPS_STRICT: eps_strict <= pwdata[7:0];
        ADDR_EPS_WEIGHT0: eps_class_weight[0] <= pwdata;
        ADDR_EPS_WEIGHT1: eps_class_weight[1] <= pwdata;
        ADDR_EOQ_MC_ADMIT: begin
          eoq_mc_drop       <= pwdata[ECOUNT_W-1:0];
          eoq_mc_congestion <= pwdata[16+:ECOUNT_W];
        end
        ADDR_IRQ_ENABLE: irq_enable <= pwdata[IRQ_BITS-1:0];
        ADDR_MC_ADAPTERS + 16'h0, ADDR_MC_ADAPTERS + 16'h4, ADDR_MC_ADAPTERS + 16'h8,
        ADDR_MC_ADAPTERS + 16'hC: begin
          for (int word = 0; word < ADAPTER_WORDS; word++) begin
            if (paddr[3:2] == 2'(word)) mc_adapters[word] <= pwdata;
          end
        end
        ADDR_MC_LANES: mc_lanes <= pwdata[NUM_LANES-1:0];
        default: begin
          if (ecs_source_selected) ecs_source[paddr[2+:ADAPTER_W]] <= {pwdata[16], pwdata[11:0]};
        end
      endcase
    end
  end

  // Collect interrupt events
  // Check the permit pool against the egress buffer, with the enable delayed alongside
  localparam int unsigned POOL_LIMIT = EGR_SLOTS / 2;

  logic [CLASS_W:0]           lossless_count;
  logic [7:0]                 permit_packets;
  logic [SLOTS_W-1:0]         packet_cells;
  logic [SLOTS_W-1:0]         pool_slots;
  logic [1:0]                 permit_asked;
  logic                       permit_on;
  logic                       permit_refused;

  always_comb begin
    lossless_count = '0;
    for (int index = 0; index < NUM_CLASSES; index++) begin
      lossless_count = lossless_count + (CLASS_W + 1)'(lossless[index]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      permit_packets <= '0;
      packet_cells   <= '0;
      pool_slots     <= '0;
      permit_asked   <= '0;
      permit_on      <= 1'b0;
      permit_refused <= 1'b0;
    end else begin
      permit_packets <= 8'(mc_permit[19:16]) * 8'(lossless_count);
      packet_cells   <= packet_slots(max_packet, cell_size_e'(cell_size_code));
      pool_slots     <= SLOTS_W'(permit_packets) * packet_cells;
      permit_asked   <= {permit_asked[0], mc_permit[0]};
      permit_on      <= permit_asked[1] && (pool_slots <= SLOTS_W'(POOL_LIMIT));
      permit_refused <= permit_asked[1] && (pool_slots > SLOTS_W'(POOL_LIMIT));
    end
  end

  assign irq_event[0] = (hlt_events.link_down != '0);
  assign irq_event[1] = (hlt_events.link_up != '0);
  assign irq_event[2] = (hrx_events.drop_length || hrx_events.drop_port || hrx_events.drop_class
                         || hrx_events.drop_group || hrx_events.drop_error || hrx_events.drop_buffer
                         || ibm_events.drop_headroom);
  assign irq_event[3] = ero_events.packet_dropped || ero_events.cell_late;
  assign irq_event[4] = (link_error != '0);
  assign irq_event[5] = (link_misrouted != '0);
  assign irq_event[6] = (link_message_dropped != '0) || merge_dropped;
  assign irq_event[7] = vca_events.grant_stale || ecs_events.status_stale;
  assign irq_event[8] = vca_events.credit_clamped;
  assign irq_event[9] = rst_events.restart_new;
  assign irq_event[10] = dsp_events.flush;
  assign irq_event[11] = permit_refused;
  assign irq_event[12] = rst_events.restart_timeout;

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_error[link]           = lnk_events[link].crc_error || lnk_events[link].hec_error;
      link_misrouted[link]       = lnk_events[link].cell_misrouted;
      link_message_dropped[link] = lnk_events[link].message_dropped;
    end
  end

  // Pick the lowest cause of this cycle and the lowest link behind it
  always_comb begin
    logic [NUM_LINKS-1:0] links;
    event_cause = '0;
    for (int cause = IRQ_BITS - 1; cause >= 0; cause--) begin
      if (irq_event[cause]) event_cause = CAUSE_W'(cause);
    end
    case (event_cause)
      CAUSE_W'(0): links = hlt_events.link_down;
      CAUSE_W'(1): links = hlt_events.link_up;
      CAUSE_W'(4): links = link_error;
      CAUSE_W'(5): links = link_misrouted;
      CAUSE_W'(6): links = link_message_dropped;
      default: links = '0;
    endcase
    event_link = '0;
    for (int link = NUM_LINKS - 1; link >= 0; link--) begin
      if (links[link]) event_link = LINK_ID_W'(link);
    end
  end

  // Name the adapter of a peer reset that ran out of time
  assign event_adapter = (event_cause == CAUSE_W'(12)) ? rst_events.timeout_adapter : '0;

  // Keep the details of the first error until software clears them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid   <= 1'b0;
      first_cause   <= '0;
      first_link    <= '0;
      first_adapter <= '0;
    end else if ((write_access && paddr == ADDR_ERR_FIRST && pwdata[31]) || !first_valid) begin
      first_valid   <= (irq_event != '0);
      first_cause   <= event_cause;
      first_link    <= event_link;
      first_adapter <= event_adapter;
    end
  end

  // Update interrupt status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      if (write_access && paddr == ADDR_IRQ_STATUS) begin
        irq_status <= (irq_status & ~pwdata[IRQ_BITS-1:0]) | irq_event;
      end else begin
        irq_status <= irq_status | irq_event;
      end
      irq <= run && ((irq_status & irq_enable) != '0);
    end
  end

  // Gather counter events
  always_comb begin
    counter_event     = '0;
    counter_event[0]  = hrx_events.packet_in;
    counter_event[1]  = hrx_events.drop_length;
    counter_event[2]  = hrx_events.drop_port;
    counter_event[3]  = hrx_events.drop_class;
    counter_event[4]  = hrx_events.drop_group;
    counter_event[5]  = hrx_events.drop_error;
    counter_event[6]  = hrx_events.drop_buffer;
    counter_event[7]  = ibm_events.packet_enqueued;
    counter_event[8]  = ibm_events.packet_discarded;
    counter_event[9]  = vca_events.grant_in;
    counter_event[10] = vca_events.grant_stale;
    counter_event[11] = vca_events.credit_clamped;
    counter_event[12] = vca_events.status_out;
    counter_event[13] = dsp_events.cell_out;
    counter_event[14] = dsp_events.packet_out;
    counter_event[15] = dsp_events.message_out;
    counter_event[16] = merge_dropped;
    counter_event[17] = ero_events.cell_late;
    counter_event[18] = ero_events.cell_skipped;
    counter_event[19] = ero_events.packet_dropped;
    counter_event[20] = ero_events.window_overrun;
    counter_event[21] = eoq_events.cell_admitted;
    counter_event[22] = eoq_events.packet_enqueued;
    counter_event[23] = eoq_events.stall_cycle;
    counter_event[24] = ecs_events.grant_out;
    counter_event[25] = ecs_events.status_in;
    counter_event[26] = ecs_events.status_stale;
    counter_event[27] = eps_events.packet_out;
    counter_event[28] = ibm_events.drop_voq_limit;
    counter_event[29] = ibm_events.drop_class_limit;
    counter_event[30] = ibm_events.drop_headroom;
    counter_event[31] = dsp_events.mc_dropped;
    counter_event[32] = rst_events.restart_in;
    counter_event[33] = rst_events.restart_new;
    counter_event[34] = rst_events.restart_stale;
    counter_event[35] = rst_events.restart_out;
    counter_event[36] = dsp_events.flush;
    counter_event[37] = vca_events.credit_aged;
    counter_event[38] = vca_events.status_refresh;
    counter_event[39] = ibm_events.packet_flushed;
    counter_event[40] = mcp_events.given;
    counter_event[41] = mcp_events.unmatched;
    counter_event[42] = rst_events.restart_timeout;
    counter_event[43] = vca_events.topup;
    counter_event[44] = vca_events.echo_wait;
    counter_event[45] = vca_events.flush_charged;
    counter_event[46] = vca_events.queue_restarted;
    counter_event[47] = mcp_events.expired;
    counter_event[48] = mcp_events.taken_back;
    counter_event[49] = mcp_events.cut;
    counter_event[50] = eps_events.packet_dropped;
    for (int link = 0; link < NUM_LINKS; link++) begin
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+0] = lnk_events[link].cell_out;
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+1] = lnk_events[link].cell_in;
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+2] = lnk_events[link].hec_error;
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+3] = lnk_events[link].crc_error;
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+4] = lnk_events[link].cell_misrouted;
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+5] = lnk_events[link].message_dropped;
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+6] = lnk_events[link].cell_flushed;
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+7] = hlt_events.link_down[link];
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+8] = lnk_events[link].cell_overflow;
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+9] = lnk_events[link].epoch_cell;
      counter_event[GLOBAL_COUNTERS+LINK_COUNTERS*link+10] = lnk_events[link].epoch_message;
    end
  end

  // Count host packets without the second register, so that a packet is included in reads set up
  // two cycles after its last beat. The event only enables the counter, the increment is local.
  always_comb begin
    counter_count    = counter_event_q;
    counter_count[0] = counter_event[0];
  end

  // Register events, then count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_event_q <= '0;
      counters        <= '0;
    end else begin
      counter_event_q <= counter_event;
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (counter_count[index]) counters[index] <= counters[index] + 1'b1;
      end
    end
  end

  // Port map, one copy for the datapath and one for register reads
  assign map_write         = map_clear || (write_access && map_selected);
  assign map_write_address = map_clear ? init_count[FPORT_W-1:0] : paddr[2+:FPORT_W];
  assign map_write_data    = map_clear ? '0 : {pwdata[MAP_VALID_BIT], pwdata[MAP_ADAPTER_BIT+:ADAPTER_W],
                                                  pwdata[LANE_W-1:0]};
  assign map_selected      = (paddr[15:11] == ADDR_PORT_MAP_BASE[15:11]) && (32'(paddr[10:2]) < NUM_FPORTS);
  assign map_read          = setup_phase && map_selected;

  bvx_ram_1r1w #(
      .DEPTH(NUM_FPORTS),
      .WIDTH(PORT_MAP_W),
      .READ_LATENCY(1)
  ) u_port_map_datapath (
      .clk(clk),
      .rst_n(rst_n),
      .write(map_write),
      .write_address(map_write_address),
      .write_data(map_write_data),
      .read(port_map.read),
      .read_address(port_map.address),
      .read_data(port_map.data)
  );

  bvx_ram_1r1w #(
      .DEPTH(NUM_FPORTS),
      .WIDTH(PORT_MAP_W),
      .READ_LATENCY(1)
  ) u_port_map_readback (
      .clk(clk),
      .rst_n(rst_n),
      .write(map_write),
      .write_address(map_write_address),
      .write_data(map_write_data),
      .read(map_read),
      .read_address(paddr[2+:FPORT_W]),
      .read_data(map_read_data)
  );

  // Place the entry fields at their register bits, which do not move with the adapter width
  always_comb begin
    map_read_entry = map_read_data;
    map_read_word  = '0;
    map_read_word[LANE_W-1:0]                  = map_read_entry.lane;
    map_read_word[MAP_ADAPTER_BIT+:ADAPTER_W] = map_read_entry.adapter;
    map_read_word[MAP_VALID_BIT]              = map_read_entry.valid;
  end

  // Multicast group tables, written whole from the staging registers
  assign mc_write = write_access && (paddr == ADDR_MC_WRITE);

  bvx_reg_groups u_groups (
      .clk(clk),
      .rst_n(rst_n),
      .clear(!run && (init_count < INIT_W'(NUM_MC_GROUPS))),
      .clear_group(init_count[MCGROUP_W-1:0]),
      .write(mc_write),
      .write_group(pwdata[MCGROUP_W-1:0]),
      .write_adapters(mc_adapters),
      .write_lanes(mc_lanes),
      .adapter_table(mc_adapter_table),
      .lane_table(mc_lane_table),
      .group_valid(mc_group_valid)
  );

  // Host statistics per lane and class, received and transmitted
  assign stats_selected = (paddr[15:11] == ADDR_HOST_STATS[15:11]);
  assign ecs_source_selected = (paddr[15:9] == ADDR_ECS_SOURCE[15:9]) && (32'(paddr[8:2]) < NUM_ADAPTERS);
  assign stats_transmit = paddr[10];

  bvx_reg_stats u_receive_stats (
      .clk(clk),
      .rst_n(rst_n),
      .clear(!run),
      .beat(hrx_tap.beat),
      .lane(hrx_tap.lane),
      .tclass(hrx_tap.tclass),
      .keep(hrx_tap.keep),
      .last(hrx_tap.last),
      .read(setup_phase && stats_selected && !stats_transmit),
      .read_entry(paddr[9:4]),
      .read_data(stats_entry[0])
  );

  bvx_reg_stats u_transmit_stats (
      .clk(clk),
      .rst_n(rst_n),
      .clear(!run),
      .beat(htx_tap.beat),
      .lane(htx_tap.lane),
      .tclass(htx_tap.tclass),
      .keep(htx_tap.keep),
      .last(htx_tap.last),
      .read(setup_phase && stats_selected && stats_transmit),
      .read_entry(paddr[9:4]),
      .read_data(stats_entry[1])
  );

  // Reorder events per source, read from the reorder unit
  assign source_selected      = (paddr[15:12] == ADDR_SOURCE_STATS[15:12])
                                && (32'(paddr[11:3]) < NUM_ADAPTERS * SOURCE_EVENTS);
  assign source_stats.read    = setup_phase && source_selected;
  assign source_stats.address = paddr[3+:SOURCE_STAT_W];

  // Return a low word and keep its high word for the next high-word read of either region
  assign stats_read_entry = stats_entry[stats_transmit];
  assign stats_counter    = source_selected ? source_stats.data
                            : paddr[3] ? stats_read_entry[STAT_W-1:0] : stats_read_entry[2*STAT_W-1:STAT_W];
  assign stats_word       = paddr[2] ? stats_snapshot : stats_counter[31:0];

  always_ff @(posedge clk) begin
    if (!rst_n) stats_snapshot <= '0;
    else if (access_phase && apb_open && (stats_selected || source_selected) && !pwrite && !paddr[2]) begin
      stats_snapshot <= stats_counter[STAT_W-1:32];
    end
  end

  // Track the egress high-water mark, restarted by any write
  always_ff @(posedge clk) begin
    if (!rst_n) egress_high_water <= '0;
    else if (write_access && paddr == ADDR_EGR_HIGH_WATER) egress_high_water <= egress_slots;
    else if (egress_slots > egress_high_water) egress_high_water <= egress_slots;
  end

  // Track the ingress high-water mark the same way
  always_ff @(posedge clk) begin
    if (!rst_n) ingress_high_water <= '0;
    else if (write_access && paddr == ADDR_ING_HIGH_WATER) ingress_high_water <= ingress_slots;
    else if (ingress_slots > ingress_high_water) ingress_high_water <= ingress_slots;
  end

  // Select read data in the setup phase
  assign link_counter_offset = paddr - ADDR_LINK_COUNTERS;

  always_comb begin
    read_data_next = '0;
    case (paddr)
      ADDR_ID: read_data_next = BLOCK_ID;
      ADDR_STATUS: read_data_next = {31'd0, run};
      ADDR_ADAPTER: begin
        read_data_next[ADAPTER_W-1:0] = adapter_id;
        read_data_next[15:8]          = restart_number;
      end
      ADDR_CELL_CONFIG: read_data_next = {2'd0, max_packet, 8'd0, num_classes, credit_size_code, cell_size_code};
      ADDR_BREAKOUT: read_data_next = {16'd0, lane_enable, 1'b0, breakout};
      ADDR_LOSSLESS: read_data_next = {24'd0, lossless};
      ADDR_LINK_ENABLE: begin
        read_data_next[NUM_LINKS-1:0]    = link_enable;
        read_data_next[16+:NUM_PLANES] = plane_enable;
      end
      ADDR_ACTIVE0, ADDR_ACTIVE1, ADDR_ACTIVE2, ADDR_ACTIVE3: begin
        for (int word = 0; word < ADAPTER_WORDS; word++) begin
          if (paddr[3:2] == 2'(word)) read_data_next = active_adapters[word];
        end
      end
      ADDR_ING_SCHED: read_data_next = ing_sched;
      ADDR_ING_WEIGHT0: read_data_next = ing_class_weight[0];
      ADDR_ING_WEIGHT1: read_data_next = ing_class_weight[1];
      ADDR_ING_ADMIT: read_data_next = {24'd0, ing_admit};
      ADDR_ING_XOFF: read_data_next = ing_xoff;
      ADDR_ING_LIMITS: read_data_next = ing_limits;
      ADDR_ING_HEADROOM: read_data_next = 32'(ing_headroom);
      ADDR_ING_RESERVE: read_data_next = 32'(ing_reserve);
      ADDR_ING_SHARED_XOFF: read_data_next = ing_shared_xoff;
      ADDR_VCA_LIMIT: read_data_next = 32'(vca_limit);
      ADDR_VCA_STEP: read_data_next = {16'd0, vca_step};
      ADDR_VCA_TIMERS: read_data_next = vca_timers;
      ADDR_LNK_CONFIG: read_data_next = {10'd0, lnk_pack_wait, 4'd0, lnk_idle_interval};
      ADDR_LNK_XOFF: read_data_next = {16'd0, lnk_xoff};
      ADDR_HLT_REACH: read_data_next = {12'd0, hlt_reach_timeout};
      ADDR_HLT_RETURN: read_data_next = {12'd0, hlt_return_hold};
      ADDR_HLT_ERROR: read_data_next = hlt_error;
      ADDR_LINK_STATUS: begin
        read_data_next[NUM_LINKS-1:0]  = hlt_status.in_service;
        read_data_next[16+:NUM_LINKS] = hlt_status.drained;
      end
      ADDR_MC_PAUSE: read_data_next = mc_pause;
      ADDR_RESTART_CONFIG: read_data_next = {restart_refresh, 15'd0, restart_enable};
      ADDR_RESTART_PEER: read_data_next = 32'(restart_peer);
      ADDR_RESTART_PEER_STATE: read_data_next = 32'(restart_peer_state);
      ADDR_RESTART_LIMIT: read_data_next = 32'(restart_limit);
      ADDR_DSP_HOLD_DOWN: read_data_next = {12'd0, dsp_hold_down};
      ADDR_DSP_FLUSH_HOLD: read_data_next = 32'(dsp_flush_hold);
      ADDR_ERO_SKEW: read_data_next = {16'd0, ero_skew};
      ADDR_ERO_REASSEMBLY: read_data_next = {12'd0, ero_reassembly};
      ADDR_ERO_STOP_LIMIT: read_data_next = {16'd0, ero_stop_limit};
      ADDR_ECS_SCHED: read_data_next = {4'd0, ecs_sched};
      ADDR_ECS_PORT_QUANTUM + 16'h0: read_data_next = {4'd0, ecs_port_quantum[0]};
      ADDR_ECS_PORT_QUANTUM + 16'h4: read_data_next = {4'd0, ecs_port_quantum[1]};
      ADDR_ECS_PORT_QUANTUM + 16'h8: read_data_next = {4'd0, ecs_port_quantum[2]};
      ADDR_ECS_PORT_QUANTUM + 16'hC: read_data_next = {4'd0, ecs_port_quantum[3]};
      ADDR_ECS_CLASS_QUANTUM + 16'h0: read_data_next = {4'd0, ecs_class_quantum[0]};
      ADDR_ECS_CLASS_QUANTUM + 16'h4: read_data_next = {4'd0, ecs_class_quantum[1]};
      ADDR_ECS_CLASS_QUANTUM + 16'h8: read_data_next = {4'd0, ecs_class_quantum[2]};
      ADDR_ECS_CLASS_QUANTUM + 16'hC: read_data_next = {4'd0, ecs_class_quantum[3]};
      ADDR_ECS_FLOW_QUOTA: read_data_next = {16'd0, ecs_flow_quota};
      ADDR_ECS_QUEUE_THRESHOLD: read_data_next = 32'(ecs_queue_threshold);
      ADDR_ECS_SLOW_THRESHOLD: read_data_next = 32'(ecs_slow_threshold);
      ADDR_ECS_STOP_THRESHOLD: read_data_next = 32'(ecs_stop_threshold);
      ADDR_ECS_OVERSPEED: read_data_next = {24'd0, ecs_overspeed};
      ADDR_ECS_PORT_RATE + 16'h0: read_data_next = {4'd0, ecs_port_rate[0]};
      ADDR_ECS_PORT_RATE + 16'h4: read_data_next = {4'd0, ecs_port_rate[1]};
      ADDR_ECS_PORT_RATE + 16'h8: read_data_next = {4'd0, ecs_port_rate[2]};
      ADDR_ECS_PORT_RATE + 16'hC: read_data_next = {4'd0, ecs_port_rate[3]};
      ADDR_ECS_LINK_THROTTLE: read_data_next = 32'(ecs_link_throttle);
      ADDR_MC_PERMIT: read_data_next = 32'(mc_permit);
      ADDR_MCP_SOURCE_TIMES: read_data_next = mcp_source_times;
      ADDR_MCP_HOME_LEASE: read_data_next = {16'd0, mcp_home_lease};
      ADDR_MCP_FREE: read_data_next = 32'(mcp_status.free);
      ADDR_MCP_STATUS: read_data_next = {2'd0, pool_slots[13:0], 13'd0, mcp_status.reset_wait, permit_refused, permit_on};
      ADDR_EPS_STRICT: read_data_next = {24'd0, eps_strict};
      ADDR_EPS_WEIGHT0: read_data_next = eps_class_weight[0];
      ADDR_EPS_WEIGHT1: read_data_next = eps_class_weight[1];
      ADDR_EOQ_MC_ADMIT: begin
        read_data_next[ECOUNT_W-1:0]  = eoq_mc_drop;
        read_data_next[16+:ECOUNT_W] = eoq_mc_congestion;
      end
      ADDR_IRQ_STATUS: read_data_next = 32'(irq_status);
      ADDR_IRQ_ENABLE: read_data_next = 32'(irq_enable);
      ADDR_ERR_FIRST: begin
        read_data_next[31]              = first_valid;
        read_data_next[12:8]            = 5'(first_cause);
        read_data_next[LINK_ID_W-1:0]   = first_link;
        read_data_next[16+:ADAPTER_W]   = first_adapter;
      end
      ADDR_MC_ADAPTERS + 16'h0, ADDR_MC_ADAPTERS + 16'h4, ADDR_MC_ADAPTERS + 16'h8,
      ADDR_MC_ADAPTERS + 16'hC: begin
        for (int word = 0; word < ADAPTER_WORDS; word++) begin
          if (paddr[3:2] == 2'(word)) read_data_next = mc_adapters[word];
        end
      end
      ADDR_MC_LANES: read_data_next = 32'(mc_lanes);
      ADDR_EGR_OCCUPANCY: read_data_next = 32'(egress_slots);
      ADDR_EGR_HIGH_WATER: read_data_next = 32'(egress_high_water);
      ADDR_ING_OCCUPANCY: read_data_next = 32'(ingress_slots);
      ADDR_ING_HIGH_WATER: read_data_next = 32'(ingress_high_water);
      ADDR_EGR_LANE_BUSY: read_data_next = 32'(egress_lanes_busy);
      default: begin
        if (ecs_source_selected) begin
          read_data_next = {15'd0, ecs_source[paddr[2+:ADAPTER_W]][12], 4'd0,
                            ecs_source[paddr[2+:ADAPTER_W]][11:0]};
        end else if (paddr[15:8] == ADDR_GLOBAL_COUNTERS[15:8]) begin
          if (paddr[7:2] < 6'(GLOBAL_COUNTERS)) read_data_next = counters[COUNTER_ID_W'(paddr[7:2])];
        end else if (link_counter_offset < 16'(4 * NUM_LINKS * LINK_STRIDE)
                     && link_counter_offset[5:2] < 4'(LINK_COUNTERS)) begin
          read_data_next = counters[COUNTER_ID_W'(GLOBAL_COUNTERS)
                                    + COUNTER_ID_W'(LINK_COUNTERS) * COUNTER_ID_W'(link_counter_offset[9:6])
                                    + COUNTER_ID_W'(link_counter_offset[5:2])];
        end
      end
    endcase
  end

  // Hold read data for the access phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data <= '0;
    end else if (setup_phase) begin
      read_data <= read_data_next;
    end
  end

  // Drive configuration
  always_comb begin
    cfg                        = '0;
    cfg.run                    = run;
    cfg.adapter_id             = adapter_id;
    cfg.restart_number         = restart_number;
    cfg.active_adapters        = active_adapters;
    cfg.breakout               = breakout;
    cfg.lane_enable            = lane_enable;
    cfg.num_classes            = num_classes;
    cfg.cell_size              = cell_size_e'(cell_size_code);
    cfg.credit_size            = credit_size_e'(credit_size_code);
    cfg.max_packet             = max_packet;
    cfg.plane_enable           = plane_enable;
    cfg.link_enable            = link_enable;
    cfg.lossless               = lossless;
    cfg.ing_class_strict       = ing_sched[7:0];
    cfg.ing_class_weight       = ing_class_weight;
    cfg.ing_unicast_weight     = ing_sched[15:8];
    cfg.ing_multicast_weight   = ing_sched[23:16];
    cfg.ing_burst              = ing_sched[31:24];
    cfg.ing_voq_shift          = ing_admit[3:0];
    cfg.ing_class_shift        = ing_admit[7:4];
    cfg.ing_xoff_level         = ing_xoff[ICOUNT_W-1:0];
    cfg.ing_xon_level          = ing_xoff[16+:ICOUNT_W];
    cfg.ing_admit_minimum      = ing_limits[ICOUNT_W-1:0];
    cfg.ing_admit_enable       = ing_limits[15];
    cfg.ing_class_scale        = ing_limits[31:16];
    cfg.ing_headroom           = ing_headroom;
    cfg.ing_reserve            = ing_reserve;
    cfg.ing_shared_xoff        = ing_shared_xoff[ICOUNT_W-1:0];
    cfg.ing_shared_xon         = ing_shared_xoff[16+:ICOUNT_W];
    cfg.vca_balance_limit      = vca_limit;
    cfg.vca_status_step        = vca_step;
    cfg.vca_aging_time         = vca_timers[15:0];
    cfg.vca_refresh_time       = vca_timers[31:16];
    cfg.lnk_idle_interval      = lnk_idle_interval;
    cfg.lnk_xoff_level         = lnk_xoff[7:0];
    cfg.lnk_xon_level          = lnk_xoff[15:8];
    cfg.lnk_pack_wait          = lnk_pack_wait;
    cfg.hlt_reach_timeout      = hlt_reach_timeout;
    cfg.hlt_return_hold        = hlt_return_hold;
    cfg.hlt_error_window       = hlt_error[19:0];
    cfg.hlt_error_threshold    = hlt_error[31:24];
    cfg.lnk_pause_refresh      = mc_pause[15:0];
    cfg.lnk_pause_expiry       = mc_pause[31:16];
    cfg.restart_enable         = restart_enable;
    cfg.restart_refresh        = restart_refresh;
    cfg.restart_peer           = restart_peer;
    cfg.restart_limit          = restart_limit;
    cfg.dsp_hold_down          = dsp_hold_down;
    cfg.dsp_flush_hold         = dsp_flush_hold;
    cfg.ero_skew_timeout       = ero_skew;
    cfg.ero_reassembly_timeout = ero_reassembly;
    cfg.ero_stop_limit         = ero_stop_limit;
    cfg.ecs_port_strict        = ecs_sched[7:0];
    cfg.ecs_class_strict       = ecs_sched[15:8];
    cfg.ecs_source_quantum     = ecs_sched[27:16];
    for (int index = 0; index < NUM_LANES; index++) begin
      cfg.ecs_port_quantum[12*index+:12] = ecs_port_quantum[index/2][16*(index%2)+:12];
      cfg.ecs_class_quantum[12*index+:12] = ecs_class_quantum[index/2][16*(index%2)+:12];
      cfg.ecs_port_rate[12*index+:12] = ecs_port_rate[index/2][16*(index%2)+:12];
    end
    for (int source = 0; source < NUM_ADAPTERS; source++) begin
      cfg.ecs_source_weight[12*source+:12] = ecs_source[source][11:0];
      cfg.ecs_source_strict[source]        = ecs_source[source][12];
    end
    cfg.ecs_link_slow          = ecs_link_throttle[4:0];
    cfg.ecs_link_stop          = ecs_link_throttle[12:8];
    cfg.ecs_flow_quota         = ecs_flow_quota;
    cfg.ecs_queue_threshold    = ecs_queue_threshold;
    cfg.ecs_slow_threshold     = ecs_slow_threshold;
    cfg.ecs_stop_threshold     = ecs_stop_threshold;
    cfg.ecs_overspeed          = ecs_overspeed;
    cfg.eps_class_strict       = eps_strict;
    cfg.eps_class_weight       = eps_class_weight;
    cfg.eoq_mc_drop_threshold  = eoq_mc_drop;
    cfg.mc_permit_enable       = permit_on;
    cfg.mc_permit_home         = mc_permit[8+:ADAPTER_W];
    cfg.mc_permit_pool         = mc_permit[19:16];
    cfg.mc_permit_no_wait      = mc_permit[20];
    cfg.mcp_unbound_hold       = mcp_source_times[7:0];
    cfg.mcp_send_limit         = mcp_source_times[15:8];
    cfg.mcp_lease              = mcp_source_times[31:16];
    cfg.mcp_home_lease         = mcp_home_lease;
    cfg.eoq_mc_congestion_threshold = eoq_mc_congestion;
  end

endmodule

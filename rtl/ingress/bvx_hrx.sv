// Host receive and segmentation

module bvx_hrx
  import bvx_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  config_t                             cfg,
  input  logic                                tvalid,
  output logic                                tready,
  input  logic               [    HOST_W-1:0] tdata,
  input  logic               [HOST_BYTES-1:0] tkeep,
  input  logic                                tlast,
  input  logic               [    LANE_W-1:0] tid,
  input  logic               [HRX_USER_W-1:0] tuser,
         bvx_table_if.reader                  port_map,
  input  logic               [NUM_MC_GROUPS-1:0] mc_group_valid,
         bvx_hrx_ibm_if.hrx                   buffer,
  output hrx_events_t                         events
);

  localparam int unsigned CELLS_W = CELL_INDEX_W + 1;
  localparam int unsigned HALF_W = HOST_W / 2;
  localparam int unsigned BEAT_BYTES_W = HOST_BYTE_W + 1;

  // Packet in progress on one port
  typedef struct packed {
    logic                 busy;
    logic                 disabled;
    logic [PKT_LEN_W-1:0] bytes;
    logic                 too_long;
    logic                 keep_error;
    logic                 no_buffer;
    logic                 over_class;
    logic                 over_headroom;
    logic                 lossy_open;
    logic [CELLS_W-1:0]   reserve;
    logic [1:0]           offset;
    logic [CELLS_W-1:0]   cells;
    logic [ISLOT_W-1:0]   head;
    logic [ISLOT_W-1:0]   second;
    logic [ISLOT_W-1:0]   third;
    logic [ISLOT_W-1:0]   last_slot;
    logic [ISLOT_W-1:0]   before_slot;
    logic [ISLOT_W-1:0]   earlier_slot;
    hrx_user_t            header;
  } context_t;

  // Packet end waiting for its port-map entry
  typedef struct packed {
    logic [LANE_W-1:0]    lane;
    logic                 first;
    logic                 disabled;
    logic [PKT_LEN_W-1:0] bytes;
    logic                 too_long;
    logic                 keep_error;
    logic                 no_buffer;
    logic                 over_class;
    logic                 over_headroom;
    logic                 error;
    logic [CELLS_W-1:0]   cells;
    logic [CELLS_W-1:0]   counted;
    logic [ISLOT_W-1:0]   head;
    logic [ISLOT_W-1:0]   second;
    logic [ISLOT_W-1:0]   third;
    logic [ISLOT_W-1:0]   tail;
    hrx_user_t            header;
  } ending_t;

  context_t     [   NUM_LANES-1:0]             contexts;
  logic         [   NUM_LANES-1:0][HOST_W-1:0] partial;
  context_t                                    state;
  context_t                                    state_next;
  hrx_user_t                                   user;
  logic         [      LANE_W-1:0]             lane;
  logic                                        beat;
  logic                                        first;
  logic                                        keep_prefix;
  logic                                        keep_ok;
  logic         [BEAT_BYTES_W-1:0]             beat_bytes;
  logic                                        upper_valid;
  logic         [     PKT_LEN_W:0]             byte_sum;
  logic                                        too_long;
  logic         [             2:0]             cell_units;
  logic                                        split;
  logic                                        cell_done;
  logic                                        tail_done;
  logic                                        take;
  logic                                        enough;
  logic                                        first_lossless;
  logic                                        lossy_room;
  logic         [       ISLOT_W:0]             lossy_reserve;
  logic         [       ISLOT_W:0]             reserve_add;
  logic         [       ISLOT_W:0]             reserve_sub;
  logic                                        granted;
  logic                                        cell_is_last;
  logic                                        end_counted;
  logic         [       CELLS_W-1:0]             end_cells;
  logic         [             1:0]             offset_next;
  logic         [      SLOT_W-1:0]             cell_next;
  logic         [   PKT_LEN_W-1:0]             limit;
  logic                                        ending_valid;
  ending_t                                     ending;
  logic                                        opening_valid;
  logic         [      LANE_W-1:0]             opening_lane;
  port_map_t    [   NUM_LANES-1:0]             port_entries;
  port_map_t                                   entry;
  drop_reason_e                                drop;

  // Take beats while the buffer has room and the block runs
  assign tready = buffer.ready && cfg.run;
  assign beat   = tvalid && tready;
  assign user   = hrx_user_t'(tuser);

  // Keep a context per TID lane, so that beats naming a lane other than the first lane
  // of a port form packets of their own and are dropped as port faults
  assign lane   = tid;
  assign first  = !contexts[lane].busy;

  // Start a fresh context on the first beat and admit or refuse the packet there, so that
  // a refused packet takes no slot. A lossy packet needs room for a maximum packet beyond
  // the lossless reservation and the lossy packets in progress, and under its class limit.
  // A lossless packet needs room for a maximum packet under its headroom.
  assign first_lossless = cfg.lossless[user.tclass];

  always_comb begin
    state = contexts[lane];
    if (first) begin
      state               = '0;
      state.header        = user;
      state.disabled      = !cfg.lane_enable[lane] || (port_of_lane(cfg.breakout, lane) != lane);
      state.no_buffer     = !first_lossless && !lossy_room;
      state.over_class    = !first_lossless && lossy_room && !buffer.class_room[user.tclass];
      state.over_headroom = first_lossless && !buffer.flow_room[{lane, user.tclass}];
      state.lossy_open    = !first_lossless && lossy_room && buffer.class_room[user.tclass];
      state.reserve       = buffer.max_cells;
    end
  end

  // Keep a maximum packet of room for every lossy packet in progress. The room flag is
  // taken from the registered sum and allows for two more packets, because a packet that
  // starts in this cycle is not yet in it.
  assign reserve_add = (beat && first && state.lossy_open) ? (ISLOT_W + 1)'(state.reserve) : '0;
  assign reserve_sub = (beat && tlast && state.lossy_open) ? (ISLOT_W + 1)'(state.reserve) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lossy_reserve <= '0;
      lossy_room    <= 1'b0;
    end else begin
      lossy_reserve <= lossy_reserve + reserve_add - reserve_sub;
      lossy_room    <= buffer.lossy_spare >= lossy_reserve + ((ISLOT_W + 1)'(buffer.max_cells) << 1);
    end
  end

  // Count bytes from TKEEP, a full beat except a prefix on the last
  assign keep_prefix = (tkeep != '0) && ((tkeep & (tkeep + 1'b1)) == '0);
  assign keep_ok     = tlast ? keep_prefix : (&tkeep);
  assign beat_bytes  = tlast ? BEAT_BYTES_W'($countones(tkeep)) : BEAT_BYTES_W'(HOST_BYTES);
  assign upper_valid = tkeep[HOST_BYTES/2];
  assign byte_sum    = {1'b0, state.bytes} + (PKT_LEN_W + 1)'(beat_bytes);
  assign too_long    = state.too_long || (byte_sum > (PKT_LEN_W + 1)'(MAX_PACKET));

  // Place the beat on the cell grid, in 64-byte cell_units
  always_comb begin
    case (cfg.cell_size)
      CELL_SIZE_192: cell_units = 3'd3;
      CELL_SIZE_256: cell_units = 3'd4;
      default:       cell_units = 3'd2;
    endcase
  end

  always_comb begin
    offset_next = 2'd0;
    if (state.offset == 2'd0) offset_next = (cell_units == 3'd2) ? 2'd0 : 2'd2;
    else if (state.offset == 2'd2) offset_next = (cell_units == 3'd4) ? 2'd0 : 2'd1;
  end

  // Find the cells this beat completes, a second one only for a short 192-byte tail
  assign split     = (cell_units == 3'd3) && (state.offset == 2'd2);
  assign cell_done = (({1'b0, state.offset} + 3'd2) >= cell_units) || tlast;
  assign tail_done = split && upper_valid && tlast;

  // Take one slot per completed cell, all or none
  assign take   = beat && cell_done && !state.no_buffer && !state.over_class && !state.over_headroom &&
                  !too_long;
  assign enough = tail_done ? buffer.free_valid[1] : buffer.free_valid[0];
  assign granted      = take && enough;
  assign cell_is_last = tlast && !tail_done;

  // Count the packet for pause at its last beat, with the cells it would hold if this beat
  // gets its slots. The grant comes too late in the cycle, so a packet that misses a slot
  // or a host check is taken off again with the same number when it is dropped.
  assign end_counted = !state.no_buffer && !state.over_class && !state.over_headroom;
  assign end_cells   = end_counted ? (state.cells + CELLS_W'(1) + CELLS_W'(tail_done)) : '0;

  assign buffer.end_valid = beat && tlast && end_counted;
  assign buffer.end_lane  = lane;
  assign buffer.end_class = state.header.tclass;
  assign buffer.end_cells = end_cells;

  assign buffer.free_pop[0] = granted;
  assign buffer.free_pop[1] = granted && tail_done;
  assign buffer.pop_class   = state.header.tclass;
  assign buffer.pop_lane    = lane;

  // Join the held part of the cell with this beat
  always_comb begin
    case (state.offset)
      2'd1:    cell_next = {{HALF_W{1'b0}}, tdata, partial[lane][0+:HALF_W]};
      2'd2:    cell_next = {tdata, partial[lane]};
      default: cell_next = {{HOST_W{1'b0}}, tdata};
    endcase
  end

  // Update the context
  always_comb begin
    state_next            = state;
    state_next.busy       = !tlast;
    state_next.bytes      = too_long ? state.bytes : byte_sum[PKT_LEN_W-1:0];
    state_next.too_long   = too_long;
    state_next.keep_error = state.keep_error || !keep_ok;
    state_next.no_buffer  = state.no_buffer || (take && !enough);
    state_next.offset     = offset_next;
    if (granted) begin
      state_next.cells = state.cells + CELLS_W'(1) + CELLS_W'(tail_done);
      if (state.cells == '0) state_next.head = buffer.free_slot[0];
      if (state.cells == CELLS_W'(1)) state_next.second = buffer.free_slot[0];
      if ((state.cells == '0) && tail_done) state_next.second = buffer.free_slot[1];
      if (state.cells == CELLS_W'(2)) state_next.third = buffer.free_slot[0];
      if ((state.cells == CELLS_W'(1)) && tail_done) state_next.third = buffer.free_slot[1];
      if (tail_done) begin
        state_next.last_slot    = buffer.free_slot[1];
        state_next.before_slot  = buffer.free_slot[0];
        state_next.earlier_slot = state.last_slot;
      end else begin
        state_next.last_slot    = buffer.free_slot[0];
        state_next.before_slot  = state.last_slot;
        state_next.earlier_slot = state.before_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contexts <= '0;
    end else if (beat) begin
      contexts[lane] <= state_next;
    end
  end

  // Hold at most one beat of the open cell
  always_ff @(posedge clk) begin
    if (beat && (offset_next == 2'd2)) partial[lane] <= tdata;
    else if (beat && (offset_next == 2'd1)) partial[lane][0+:HALF_W] <= tdata[HALF_W+:HALF_W];
  end

  // Look up the destination port on the first beat
  assign port_map.read    = beat && first;
  assign port_map.address = user.dst_port;

  // Write whole cells in the cycle after their last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer.cell_write <= 1'b0;
      buffer.tail_write <= 1'b0;
      buffer.link_valid <= 1'b0;
    end else begin
      buffer.cell_write <= granted;
      buffer.tail_write <= granted && tail_done;
      buffer.link_valid <= granted && (state.cells >= CELLS_W'(3)) && !cell_is_last;
    end
  end

  // The last cell of a packet gets no link, the reader takes it from the tail
  always_ff @(posedge clk) begin
    buffer.cell_slot <= buffer.free_slot[0];
    buffer.cell_data <= cell_next;
    buffer.tail_slot <= buffer.free_slot[1];
    buffer.tail_data <= tdata[HALF_W+:HALF_W];
    buffer.link_from <= state.earlier_slot;
    buffer.link_to   <= buffer.free_slot[0];
  end

  // Carry the packet end to the port-map result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ending_valid  <= 1'b0;
      opening_valid <= 1'b0;
    end else begin
      ending_valid  <= beat && tlast;
      opening_valid <= port_map.read;
    end
  end

  always_ff @(posedge clk) begin
    opening_lane      <= lane;
    ending.lane       <= lane;
    ending.first      <= first;
    ending.bytes      <= state_next.bytes;
    ending.too_long   <= state_next.too_long;
    ending.keep_error <= state_next.keep_error;
    ending.disabled   <= state.disabled;
    ending.no_buffer  <= state_next.no_buffer;
    ending.over_class <= state.over_class;
    ending.over_headroom <= state.over_headroom;
    ending.error      <= user.error;
    ending.cells      <= state_next.cells;
    ending.counted    <= end_cells;
    ending.head       <= state_next.head;
    ending.second     <= state_next.second;
    ending.third      <= state_next.third;
    ending.tail       <= state_next.last_slot;
    ending.header     <= state.header;
  end

  // Keep the port-map entry of each open packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_entries <= '0;
    end else if (opening_valid) begin
      port_entries[opening_lane] <= port_map_t'(port_map.data);
    end
  end

  assign entry = ending.first ? port_map_t'(port_map.data) : port_entries[ending.lane];

  // Check the packet, first failing check names the reason
  always_ff @(posedge clk)
    limit <= (cfg.max_packet < PKT_LEN_W'(MAX_PACKET)) ? cfg.max_packet : PKT_LEN_W'(MAX_PACKET);

  always_comb begin
    if (ending.keep_error || ending.too_long || (ending.bytes < PKT_LEN_W'(MIN_PACKET)) ||
        (ending.bytes > limit))
      drop = DROP_LENGTH;
    else if (ending.disabled || (!ending.header.multicast && !entry.valid)) drop = DROP_PORT;
    else if ({1'b0, ending.header.tclass} >= cfg.num_classes) drop = DROP_CLASS;
    else if (ending.header.multicast && !mc_group_valid[ending.header.mc_group]) drop = DROP_GROUP;
    else if (ending.error) drop = DROP_ERROR;
    else if (ending.no_buffer) drop = DROP_BUFFER;
    else drop = DROP_NONE;
  end

  // Hand the packet end to the buffer. The packet count does not wait for the port map, so it
  // leads the drop counts by a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer.packet_valid <= 1'b0;
      events              <= '0;
    end else begin
      buffer.packet_valid <= ending_valid;
      events.packet_in    <= beat && tlast;
      events.drop_length  <= ending_valid && (drop == DROP_LENGTH);
      events.drop_port    <= ending_valid && (drop == DROP_PORT);
      events.drop_class   <= ending_valid && (drop == DROP_CLASS);
      events.drop_group   <= ending_valid && (drop == DROP_GROUP);
      events.drop_error   <= ending_valid && (drop == DROP_ERROR);
      events.drop_buffer  <= ending_valid && (drop == DROP_BUFFER);
    end
  end

  always_ff @(posedge clk) begin
    buffer.packet.drop        <= drop;
    buffer.packet.head        <= ending.head;
    buffer.packet.tail        <= ending.tail;
    buffer.packet.cells       <= ending.cells;
    buffer.packet.bytes       <= ending.bytes;
    buffer.packet.dst_port    <= ending.header.dst_port;
    buffer.packet.dst_adapter <= entry.adapter;
    buffer.packet.dst_lane    <= entry.lane;
    buffer.packet.tclass      <= ending.header.tclass;
    buffer.packet.src_lane    <= ending.lane;
    buffer.packet.multicast   <= ending.header.multicast;
    buffer.packet.mc_group    <= ending.header.mc_group;
    buffer.packet_second      <= ending.second;
    buffer.packet_third       <= ending.third;
    buffer.packet_over_class  <= (drop == DROP_NONE) && ending.over_class;
    buffer.packet_over_headroom <= (drop == DROP_NONE) && ending.over_headroom;
    buffer.packet_counted     <= ending.counted;
  end

endmodule

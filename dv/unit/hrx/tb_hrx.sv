// Host receive testbench

module tb_hrx;
  import bvx_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // Packet as sent on the host bus
  typedef struct {
    int id;
    int bytes;
    int port;
    int dst_port;
    int tclass;
    bit multicast;
    int group;
    bit error;
    bit keep_error;
    int keep_beat;
    bit no_buffer;
    int refusal;
    int beats;
    int taken;
    int counted;
  } packet_t;

  // Port with a packet in progress
  typedef struct {
    bit      busy;
    packet_t packet;
    int      beat;
  } port_t;

  logic    clk = 1'b0;
  logic    rst_n;
  config_t cfg;
  logic    [NUM_MC_GROUPS-1:0] mc_group_valid;
  config_t cfg_next;
  logic    tvalid;
  logic    tready;
  logic [HOST_W-1:0] tdata;
  logic [HOST_BYTES-1:0] tkeep;
  logic    tlast;
  logic [LANE_W-1:0] tid;
  logic [HRX_USER_W-1:0] tuser;
  hrx_events_t events;

  bvx_table_if #(
      .ADDR_W(FPORT_W),
      .DATA_W($bits(port_map_t))
  ) port_map (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_hrx_ibm_if buffer (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_hrx dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tvalid(tvalid),
      .tready(tready),
      .tdata(tdata),
      .tkeep(tkeep),
      .tlast(tlast),
      .tid(tid),
      .tuser(tuser),
      .port_map(port_map),
      .mc_group_valid(mc_group_valid),
      .buffer(buffer),
      .events(events)
  );

  // Test state
  int                       passed = 0;
  int                       failed = 0;
  int                       phase_errors = 0;
  longint                   cycle = 0;
  int unsigned              seed = 32'h0bad_cafe;
  port_map_t                table_entries         [         NUM_FPORTS];
  int                       pool                  [                  $];
  bit                       owned                 [          ING_SLOTS];
  logic        [SLOT_W-1:0] memory                [ING_SLOTS];
  int                       next_slot             [          ING_SLOTS];
  port_t                    ports                 [          NUM_LANES];
  packet_t                  finished              [          NUM_LANES] [$];
  int                       port_list             [                  $];
  int                       stray_list            [                  $];
  int                       stray_percent = 4;
  int                       next_id = 1;
  int                       cell_size_bytes = 128;
  int                       packets_to_send = 0;
  int                       outstanding = 0;
  int                       ready_percent = 90;
  int                       valid_percent = 90;
  int                       starve_percent = 0;
  int                       lossy_stop_percent = 0;
  int                       room_stop_percent = 0;
  int                       cover_lossy_stopped = 0;
  int                       cover_refused[3];
  logic [ISLOT_W:0]         spare_before = '1;
  int                       starve_left = 0;
  bit                       one_beat = 1'b0;
  bit                       noisy_sideband = 1'b0;
  bit                       holding = 1'b0;
  bit                       beat_taken = 1'b0;
  int                       holding_port = 0;
  longint                   beats_accepted = 0;
  int                       drop_counts           [                  8];
  int                       event_counts          [                  8];
  int                       packets_in = 0;
  int                       events_in = 0;
  int                       read_policy = 1;
  int                       read_now = -1;
  int                       read_next = -1;
  int                       last_pops[$];
  int                       pops_now[$];
  int                       cover_steered = 0;
  int                       cover_double = 0;
  int                       cover_end_counted = 0;
  int                       cover_spanning [3];

  // Random numbers from a fixed seed
  function automatic int unsigned random_word();
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 17);
    seed = seed ^ (seed << 5);
    return seed;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return (random_word() % 100) < percent;
  endfunction

  function automatic logic [7:0] packet_byte(int id, int position);
    int unsigned mix;
    mix = id * 32'h9e37_79b1 + position * 32'h85eb_ca6b;
    return mix[27:20];
  endfunction

  task automatic fail(string message);
    failed++;
    phase_errors++;
    if (failed < 20) $display("[tb_hrx] cycle %0d: FAIL %s", cycle, message);
    $fflush;
  endtask

  // Clock, cycle count and watchdog
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[tb_hrx] watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Port map with one cycle of read latency
  always @(posedge clk) begin
    if (port_map.read) port_map.data <= table_entries[port_map.address];
  end

  // Ports of the breakout setting, named by their first lane
  task automatic set_breakout(logic [6:0] breakout);
    cfg_next.breakout = breakout;
    port_list.delete();
    stray_list.delete();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (int'(port_of_lane(breakout, LANE_W'(lane))) == lane) port_list.push_back(lane);
      else stray_list.push_back(lane);
    end
  endtask

  // Choose a packet, mostly good
  function automatic packet_t new_packet(int port);
    packet_t packet;
    int kind;
    packet.id = next_id++;
    packet.port = port;
    kind = random_range(0, 99);
    if (one_beat) packet.bytes = random_range(MIN_PACKET, HOST_BYTES);
    else if (kind < 5) packet.bytes = random_range(1, MIN_PACKET - 1);
    else if (kind < 35) packet.bytes = random_range(MIN_PACKET, 600);
    else if (kind < 95) packet.bytes = random_range(601, MAX_PACKET);
    else packet.bytes = random_range(MAX_PACKET + 1, MAX_PACKET + 300);
    packet.beats = (packet.bytes + HOST_BYTES - 1) / HOST_BYTES;
    packet.multicast = !one_beat && chance(5);
    packet.dst_port = random_range(0, NUM_FPORTS - 1);
    packet.tclass = one_beat ? random_range(0, int'(cfg_next.num_classes) - 1) :
        random_range(0, NUM_CLASSES - 1);
    packet.group = random_range(0, NUM_MC_GROUPS - 1);
    packet.error = !one_beat && chance(3);
    packet.keep_error = !one_beat && chance(3);
    packet.keep_beat = random_range(0, packet.beats - 1);
    packet.no_buffer = 1'b0;
    packet.refusal = 0;
    return packet;
  endfunction

  // Drop reason the specification gives, in order of precedence
  function automatic drop_reason_e expected_drop(packet_t packet);
    int limit;
    limit = (int'(cfg_next.max_packet) < MAX_PACKET) ? int'(cfg_next.max_packet) : MAX_PACKET;
    if (packet.keep_error || (packet.bytes < MIN_PACKET) || (packet.bytes > limit))
      return DROP_LENGTH;
    if (!cfg_next.lane_enable[packet.port] || (int'(port_of_lane(
            cfg_next.breakout, LANE_W'(packet.port)
        )) != packet.port) || (!packet.multicast && !table_entries[packet.dst_port].valid))
      return DROP_PORT;
    if (packet.tclass >= int'(cfg_next.num_classes)) return DROP_CLASS;
    if (packet.multicast && !mc_group_valid[packet.group]) return DROP_GROUP;
    if (packet.error) return DROP_ERROR;
    if (packet.no_buffer) return DROP_BUFFER;
    return DROP_NONE;
  endfunction

  // Cells whose last byte falls in a beat
  function automatic int cells_ending(packet_t packet, int beat);
    int low;
    int high;
    int count;
    low   = beat * HOST_BYTES;
    high  = low + ((beat == packet.beats - 1) ? packet.bytes - low : HOST_BYTES);
    count = 0;
    for (int start = 0; start < packet.bytes; start += cell_size_bytes) begin
      int last;
      last = ((start + cell_size_bytes < packet.bytes) ? start + cell_size_bytes : packet.bytes) - 1;
      if ((last >= low) && (last < high)) count++;
    end
    return count;
  endfunction

  // Drive the next beat of some port
  task automatic drive_beat();
    int port;
    port_t state;
    hrx_user_t user;
    int low;
    int count;
    if (holding) return;
    tvalid = 1'b0;
    if (!chance(valid_percent)) return;
    port  = port_list[random_range(0, port_list.size()-1)];
    state = ports[port];
    if (!state.busy) begin
      if (packets_to_send == 0) return;
      packets_to_send--;
      outstanding++;
      state.busy   = 1'b1;
      state.packet = new_packet(port);
      state.beat   = 0;
      ports[port]  = state;
    end
    low   = state.beat * HOST_BYTES;
    count = (state.beat == state.packet.beats - 1) ? state.packet.bytes - low : HOST_BYTES;
    for (int position = 0; position < HOST_BYTES; position++) begin
      tdata[8*position+:8] = (position < count) ? packet_byte(state.packet.id, low + position) :
          8'hxx;
    end
    tkeep = (count == HOST_BYTES) ? '1 : ((HOST_BYTES)'(1) << count) - 1'b1;
    tlast = (state.beat == state.packet.beats - 1);

    // A hole at the end of the last beat would only shorten the packet, so keep it inside
    if (state.packet.keep_error && (state.beat == state.packet.keep_beat))
      tkeep[random_range(0, (tlast && (count > 1)) ? count - 2 : count - 1)] = 1'b0;
    user = '0;
    user.dst_port = FPORT_W'(state.packet.dst_port);
    user.tclass = CLASS_W'(state.packet.tclass);
    user.multicast = state.packet.multicast;
    user.mc_group = MCGROUP_W'(state.packet.group);
    user.error = tlast && state.packet.error;

    // Scramble the sideband of later beats, which host receive must ignore
    if (noisy_sideband && (state.beat > 0)) begin
      user.dst_port = FPORT_W'(random_range(0, NUM_FPORTS - 1));
      user.tclass = CLASS_W'(random_range(0, NUM_CLASSES - 1));
      user.multicast = chance(50);
      user.mc_group = MCGROUP_W'(random_range(0, NUM_MC_GROUPS - 1));
      if (!tlast) user.error = chance(50);
    end
    tuser = HRX_USER_W'(user);
    tid = LANE_W'(port);
    tvalid = 1'b1;
    holding_port = port;
  endtask

  // Record an accepted beat; its completed cells take slots all together or not at all
  task automatic take_beat();
    port_t state;
    int ending;
    int expected;
    int counted;
    bit too_long;
    bit open;
    state    = ports[holding_port];
    ending   = cells_ending(state.packet, state.beat);
    too_long = ((state.beat + 1) * HOST_BYTES > MAX_PACKET) && (state.packet.bytes > MAX_PACKET);
    expected = 0;

    // Admission at the first beat: room beyond the reservation from the spare of the cycle
    // before, then the class and headroom flags of this cycle
    if (state.beat == 0) begin
      if (cfg.lossless[state.packet.tclass]) begin
        if (!buffer.flow_room[state.packet.port*NUM_CLASSES+state.packet.tclass])
          state.packet.refusal = 2;
      end else if (spare_before == '0) begin
        state.packet.no_buffer = 1'b1;
        cover_lossy_stopped++;
      end else if (!buffer.class_room[state.packet.tclass]) begin
        state.packet.refusal = 1;
      end
      cover_refused[state.packet.refusal]++;
    end
    open = !state.packet.no_buffer && (state.packet.refusal == 0);
    if (!state.packet.no_buffer && (state.packet.refusal == 0) && !too_long && (ending > 0)) begin
      if (buffer.free_valid[ending-1]) expected = ending;
      else state.packet.no_buffer = 1'b1;
    end
    if (!state.packet.keep_error && (pops_now.size() != expected))
      fail($sformatf("packet %0d beat %0d took %0d slots, expected %0d", state.packet.id,
                     state.beat, pops_now.size(), expected));

    // The last beat counts the packet for pause with the cells it would hold
    if (state.beat == state.packet.beats - 1) begin
      counted = open ? state.packet.taken + ending : 0;
      if (state.packet.keep_error && open) counted = int'(buffer.end_cells);
      if ((buffer.end_valid != open) ||
          (open && ((int'(buffer.end_lane) != holding_port) ||
                    (int'(buffer.end_class) != state.packet.tclass) || (int'(buffer.end_cells) != counted))))
        fail($sformatf("packet %0d end for pause: valid %0d lane %0d class %0d cells %0d, expected %0d cells",
                       state.packet.id, buffer.end_valid, buffer.end_lane, buffer.end_class,
                       buffer.end_cells, open ? counted : -1));
      state.packet.counted = counted;
      if (open) cover_end_counted++;
    end else if (buffer.end_valid) begin
      fail($sformatf("packet %0d beat %0d counted as a packet end", state.packet.id, state.beat));
    end
    state.packet.taken += pops_now.size();
    if (ending == 2) cover_double++;
    if ((ending > 0) && (state.beat > 0) && (read_policy == 2)) cover_spanning[cfg.cell_size]++;
    beats_accepted++;
    state.beat++;
    if (state.beat == state.packet.beats) begin
      finished[holding_port].push_back(state.packet);
      state.busy = 1'b0;
    end
    ports[holding_port] = state;
  endtask

  // Rebuild a chain from its head, second, third, links and tail, the last cell having no link
  function automatic void chain_slots(int head, int second, int third, int tail, int cells,
                                      ref int slots[$]);
    slots.delete();
    for (int index = 0; index < cells; index++) begin
      if (index == 0) slots.push_back(head);
      else if (index == cells - 1) slots.push_back(tail);
      else if (index == 1) slots.push_back(second);
      else if (index == 2) slots.push_back(third);
      else slots.push_back(next_slot[slots[index-3]]);
    end
  endfunction

  // Check a packet end against the packet that was sent
  task automatic check_packet();
    packet_t packet;
    drop_reason_e drop;
    int slots[$];
    int lane;
    int cells;
    port_map_t entry;
    lane = int'(buffer.packet.src_lane);
    packets_in++;
    if (finished[lane].size() == 0) begin
      fail($sformatf("packet end for lane %0d with no packet sent", lane));
      return;
    end
    packet = finished[lane].pop_front();
    outstanding--;
    drop = expected_drop(packet);
    drop_counts[int'(buffer.packet.drop)]++;
    if (buffer.packet.drop != drop) begin
      fail($sformatf(
           "packet %0d of %0d bytes dropped as %s, expected %s",
           packet.id,
           packet.bytes,
           buffer.packet.drop.name(),
           drop.name()
           ));
    end
    cells = int'(buffer.packet.cells);
    chain_slots(int'(buffer.packet.head), int'(buffer.packet_second), int'(buffer.packet_third),
                int'(buffer.packet.tail), cells, slots);
    if ((cells >= 2) && (int'(buffer.packet_second) != slots[1]))
      fail($sformatf("packet %0d second slot differs from its chain", packet.id));
    if (buffer.packet_over_class != ((drop == DROP_NONE) && (packet.refusal == 1)))
      fail($sformatf("packet %0d class refusal flag %0d", packet.id, buffer.packet_over_class));
    if (buffer.packet_over_headroom != ((drop == DROP_NONE) && (packet.refusal == 2)))
      fail($sformatf("packet %0d headroom refusal flag %0d", packet.id, buffer.packet_over_headroom));
    if (int'(buffer.packet_counted) != packet.counted)
      fail($sformatf("packet %0d carries %0d counted cells, its end counted %0d", packet.id,
                     buffer.packet_counted, packet.counted));
    if ((packet.refusal != 0) && (cells != 0))
      fail($sformatf("packet %0d refused at its first beat holds %0d cells", packet.id, cells));
    if ((drop == DROP_NONE) && (packet.refusal == 0)) begin
      entry = table_entries[packet.dst_port];
      if ((cells != (packet.bytes + cell_size_bytes - 1) / cell_size_bytes) ||
          (int'(buffer.packet.bytes) != packet.bytes) || (int'(buffer.packet.tclass) != packet.tclass) ||
          (int'(buffer.packet.dst_port) != packet.dst_port) || (buffer.packet.multicast != packet.multicast) ||
          (int'(buffer.packet.mc_group) != packet.group) ||
          (!packet.multicast && ((buffer.packet.dst_adapter != entry.adapter) ||
                                 (buffer.packet.dst_lane != entry.lane))))
        fail($sformatf(
             "packet %0d fields: cells %0d bytes %0d", packet.id, cells, buffer.packet.bytes));
      // Compare every byte through the written cells
      for (int position = 0; position < packet.bytes; position++) begin
        int cell_number;
        int offset;
        logic [7:0] stored;
        cell_number = position / cell_size_bytes;
        offset = position % cell_size_bytes;
        stored = memory[slots[cell_number]][8*offset+:8];
        if (stored !== packet_byte(packet.id, position)) begin
          fail($sformatf("packet %0d byte %0d in cell %0d", packet.id, position, cell_number));
          break;
        end
      end
    end

    // Hand every slot of the chain back
    foreach (slots[index]) begin
      if (!owned[slots[index]])
        fail($sformatf("chain of packet %0d holds slot %0d not allocated", packet.id, slots[index]
             ));
      owned[slots[index]] = 1'b0;
      pool.push_back(slots[index]);
    end
  endtask

  // Offer two slots from different sub-banks, neither in the sub-bank read next cycle
  task automatic offer_slots();
    int found;
    int first_bank;
    read_now = read_next;
    case (read_policy)
      0: read_next = -1;
      2: read_next = (pool.size() > 0) ? pool[0] / 256 : -1;
      default: read_next = chance(60) ? random_range(0, 63) : -1;
    endcase
    buffer.free_valid = '0;
    buffer.free_slot  = '0;
    if (starve_left > 0) return;
    found = 0;
    first_bank = -1;
    foreach (pool[position]) begin
      int bank;
      bank = pool[position] / 256;
      if ((bank == read_next) || (bank == first_bank)) begin
        if ((bank == read_next) && (found == 0)) cover_steered++;
        continue;
      end
      buffer.free_valid[found] = 1'b1;
      buffer.free_slot[found]  = ISLOT_W'(pool[position]);
      first_bank = bank;
      found++;
      if (found == 2) break;
    end
  endtask

  // One cycle, driven at the falling edge and checked before the rising edge
  task automatic step();
    @(negedge clk);
    cfg = cfg_next;
    if (holding && beat_taken) holding = 1'b0;
    beat_taken = 1'b0;
    drive_beat();
    buffer.ready = chance(ready_percent);
    if (starve_left > 0) starve_left--;
    else if (chance(starve_percent)) starve_left = random_range(1, 30);
    offer_slots();
    spare_before = buffer.lossy_spare;
    buffer.lossy_spare = chance(lossy_stop_percent) ? '0 : '1;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++)
      buffer.class_room[tclass] = !chance(room_stop_percent);
    for (int flow = 0; flow < PAUSE_W; flow++) buffer.flow_room[flow] = !chance(room_stop_percent);
    #1;
    pops_now.delete();
    for (int index = 0; index < 2; index++) begin
      if (buffer.free_pop[index]) begin
        if (!buffer.free_valid[index]) fail("pop with no free slot");
        else pops_now.push_back(int'(buffer.free_slot[index]));
      end
    end
    if (tvalid && tready) begin
      take_beat();
      beat_taken = 1'b1;
    end else if (pops_now.size() > 0) begin
      fail("slot taken without a beat");
    end else if (buffer.end_valid) begin
      fail("packet end counted without a beat");
    end
    holding = tvalid && !tready;
    foreach (pops_now[index]) begin
      owned[pops_now[index]] = 1'b1;
      foreach (pool[position]) begin
        if (pool[position] == pops_now[index]) begin
          pool.delete(position);
          break;
        end
      end
    end

    // Whole cells land in the cycle after their slots were taken, away from the read
    if ((int'(buffer.cell_write) + int'(buffer.tail_write)) != last_pops.size())
      fail($sformatf("%0d cell writes for %0d slots taken", buffer.cell_write + buffer.tail_write,
                     last_pops.size()));
    if (buffer.cell_write) begin
      if ((last_pops.size() < 1) || (int'(buffer.cell_slot) != last_pops[0]))
        fail("cell written to a slot not taken in the previous cycle");
      if (int'(buffer.cell_slot) / 256 == read_now) fail("cell written in the sub-bank being read");
      memory[buffer.cell_slot] = buffer.cell_data;
    end
    if (buffer.tail_write) begin
      if ((last_pops.size() < 2) || (int'(buffer.tail_slot) != last_pops[1]))
        fail("tail cell written to a slot not taken in the previous cycle");
      if (int'(buffer.tail_slot) / 256 == read_now) fail("tail cell written in the sub-bank being read");
      memory[buffer.tail_slot][HOST_W/2-1:0] = buffer.tail_data;
    end
    last_pops = pops_now;
    if (buffer.link_valid) next_slot[buffer.link_from] = int'(buffer.link_to);
    if (buffer.packet_valid) check_packet();
    if (events.packet_in) events_in++;
    if (events.drop_length) event_counts[DROP_LENGTH]++;
    if (events.drop_port) event_counts[DROP_PORT]++;
    if (events.drop_class) event_counts[DROP_CLASS]++;
    if (events.drop_error) event_counts[DROP_ERROR]++;
    if (events.drop_group) event_counts[DROP_GROUP]++;
    if (events.drop_buffer) event_counts[DROP_BUFFER]++;
  endtask

  task automatic finish_phase(string name);
    int guard = 0;
    while (((packets_to_send > 0) || (outstanding > 0)) && (guard < 500000)) begin
      step();
      guard++;
    end
    repeat (10) step();
    if (guard >= 500000) fail($sformatf("%s left %0d packets unfinished", name, outstanding));
    if (phase_errors == 0) begin
      passed++;
      $display("[tb_hrx] %s: pass", name);
    end else begin
      $display("[tb_hrx] %s: %0d errors", name, phase_errors);
    end
    $fflush;
    phase_errors = 0;
  endtask

  // Interleaved ports with every kind of packet
  task automatic run_mix(cell_size_e size, logic [6:0] breakout, int count);
    string name;
    cfg_next.cell_size = size;
    cell_size_bytes = int'(cell_bytes(size));
    set_breakout(breakout);
    name = $sformatf("cells %0d breakout %b", cell_size_bytes, breakout);
    $display("[tb_hrx] %s: %0d packets over %0d ports", name, count, port_list.size());
    packets_to_send = count;
    finish_phase(name);
  endtask

  initial begin
    cfg_next = '0;
    cfg = '0;
    cfg_next.num_classes = 4'd6;
    cfg_next.lane_enable = '1;
    cfg_next.max_packet = PKT_LEN_W'(MAX_PACKET);
    tvalid = 1'b0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    tid = '0;
    tuser = '0;
    buffer.ready = 1'b0;
    buffer.free_valid = '0;
    buffer.free_slot = '0;
    buffer.lossy_spare = '1;
    buffer.max_cells = (CELL_INDEX_W + 1)'(MAX_CELLS);
    buffer.class_room = '1;
    buffer.flow_room = '1;
    for (int port = 0; port < NUM_FPORTS; port++) begin
      table_entries[port].valid = chance(92);
      table_entries[port].adapter = ADAPTER_W'(random_range(0, NUM_ADAPTERS - 1));
      table_entries[port].lane = LANE_W'(random_range(0, NUM_LANES - 1));
    end
    for (int group = 0; group < NUM_MC_GROUPS; group++) mc_group_valid[group] = chance(60);
    for (int slot = 0; slot < ING_SLOTS; slot++) pool.push_back(slot);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("[tb_hrx] reset released");

    // Nothing is taken before run
    set_breakout(7'b0);
    packets_to_send = 1;
    repeat (20) begin
      step();
      if (tready) fail("TREADY high before run");
    end
    if (phase_errors == 0) passed++;
    $display("[tb_hrx] no beat before run: %s", (phase_errors == 0) ? "pass" : "fail");
    phase_errors = 0;
    cfg_next.run = 1'b1;
    finish_phase("first packet after run");

    // Cell sizes and breakout modes
    run_mix(CELL_SIZE_128, 7'b0000000, 150);
    run_mix(CELL_SIZE_192, 7'b0000001, 150);
    run_mix(CELL_SIZE_256, 7'b0000111, 150);
    run_mix(CELL_SIZE_192, 7'b1111111, 300);
    run_mix(CELL_SIZE_128, 7'b0001011, 200);
    run_mix(CELL_SIZE_256, 7'b1111111, 200);
    run_mix(CELL_SIZE_192, 7'b0001011, 200);

    // Read the sub-bank of the next free slot in every cycle, including the last beat
    // of every cell
    read_policy = 2;
    run_mix(CELL_SIZE_128, 7'b1111111, 100);
    run_mix(CELL_SIZE_192, 7'b1111111, 150);
    run_mix(CELL_SIZE_256, 7'b0001011, 150);
    read_policy = 1;
    for (int size = 0; size < 3; size++) begin
      if (cover_spanning[size] == 0)
        fail($sformatf("no cell completed under a read with %0d-byte cells", cell_bytes(cell_size_e'(size))));
    end
    $display("[tb_hrx] cover: offers steered off the read %0d, beats completing two cells %0d",
             cover_steered, cover_double);
    if ((cover_steered == 0) || (cover_double == 0)) fail("a slot offer case was never reached");
    $display("[tb_hrx] cover: packet ends counted for pause %0d", cover_end_counted);
    if (cover_end_counted == 0) fail("no packet end was counted for pause");

    // Ports with their first lane disabled
    cfg_next.lane_enable = 8'b1010_1110;
    run_mix(CELL_SIZE_128, 7'b1111111, 150);
    cfg_next.lane_enable = '1;

    // Sideband taken from the first beat, the error flag from the last
    noisy_sideband = 1'b1;
    $display("[tb_hrx] sideband of later beats scrambled");
    run_mix(CELL_SIZE_128, 7'b0001011, 150);
    run_mix(CELL_SIZE_192, 7'b1111111, 150);
    noisy_sideband = 1'b0;

    // Programmed packet limit
    cfg_next.max_packet  = PKT_LEN_W'(1500);
    run_mix(CELL_SIZE_192, 7'b0000111, 150);
    cfg_next.max_packet = PKT_LEN_W'(MAX_PACKET);

    // Free list running dry
    starve_percent = 3;
    run_mix(CELL_SIZE_128, 7'b1111111, 200);
    run_mix(CELL_SIZE_192, 7'b0000001, 150);
    starve_percent = 0;
    if (drop_counts[DROP_BUFFER] == 0) fail("no packet lost its buffer");

    // Admission at the first beat, lossy packets against the reservation and their class
    // limit, lossless packets against their headroom
    cfg_next.lossless = 8'b0101_0101;
    lossy_stop_percent = 5;
    room_stop_percent = 10;
    run_mix(CELL_SIZE_128, 7'b1111111, 200);
    run_mix(CELL_SIZE_192, 7'b0000111, 150);
    run_mix(CELL_SIZE_256, 7'b0000001, 150);
    lossy_stop_percent = 0;
    room_stop_percent = 0;
    cfg_next.lossless = '0;
    $display("[tb_hrx] cover: refused at the first beat for the reservation %0d, class limit %0d, headroom %0d",
             cover_lossy_stopped, cover_refused[1], cover_refused[2]);
    if ((cover_lossy_stopped == 0) || (cover_refused[1] == 0) || (cover_refused[2] == 0))
      fail("an admission refusal was never reached");

    // One-beat packets at one per cycle
    begin
      longint start_beats;
      longint start_cycle;
      int permille;
      one_beat = 1'b1;
      ready_percent = 100;
      valid_percent = 100;
      set_breakout(7'b1111111);
      cfg_next.cell_size = CELL_SIZE_128;
      cell_size_bytes = 128;
      packets_to_send = 3000;
      repeat (100) step();
      start_beats = beats_accepted;
      start_cycle = cycle;
      repeat (2000) step();
      permille = int'((beats_accepted - start_beats) * 1000 / (cycle - start_cycle));
      $display("[tb_hrx] one-beat packets: %0d per 1000 cycles", permille);
      if (permille < 1000) fail("one-beat packets below one per cycle");
      finish_phase("one-beat packets at one per cycle");
      one_beat = 1'b0;
    end

    // Reset under traffic, then a packet in the first cycle after reset
    ready_percent = 90;
    valid_percent = 90;
    set_breakout(7'b1111111);
    cfg_next.cell_size = CELL_SIZE_192;
    cell_size_bytes = 192;
    packets_to_send = 100000;
    repeat (500) step();
    @(negedge clk);
    rst_n = 1'b0;
    tvalid = 1'b0;
    holding = 1'b0;
    beat_taken = 1'b0;
    foreach (ports[port]) ports[port].busy = 1'b0;
    foreach (finished[port]) finished[port].delete();
    last_pops.delete();
    read_next = -1;
    for (int slot = 0; slot < ING_SLOTS; slot++) begin
      if (owned[slot]) begin
        owned[slot] = 1'b0;
        pool.push_back(slot);
      end
    end
    outstanding = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    packets_to_send = 300;
    valid_percent = 100;
    ready_percent = 100;
    step();
    if (!(tvalid && tready)) fail("no beat taken in the first cycle after reset");
    valid_percent = 90;
    ready_percent = 90;
    finish_phase("reset under traffic");

    // Counters and slots
    if (events_in != packets_in)
      fail($sformatf("%0d packet events for %0d packets", events_in, packets_in));
    for (int reason = 1; reason < 7; reason++) begin
      if (event_counts[reason] != drop_counts[reason])
        fail($sformatf(
             "drop events of reason %0d: %0d, packets %0d",
             reason,
             event_counts[reason],
             drop_counts[reason]
             ));
    end
    if (pool.size() != ING_SLOTS)
      fail($sformatf("%0d slots not returned", ING_SLOTS - pool.size()));
    $display("[tb_hrx] drops: length %0d, port %0d, class %0d, group %0d, error %0d, buffer %0d",
             drop_counts[DROP_LENGTH], drop_counts[DROP_PORT], drop_counts[DROP_CLASS],
             drop_counts[DROP_GROUP], drop_counts[DROP_ERROR], drop_counts[DROP_BUFFER]);
    if (drop_counts[DROP_GROUP] == 0) fail("no multicast packet reached the group check");
    if (phase_errors == 0) passed++;
    $display("[tb_hrx] events and slots: %s", (phase_errors == 0) ? "pass" : "fail");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

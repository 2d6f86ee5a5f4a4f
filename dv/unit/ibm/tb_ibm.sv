// Ingress buffer manager testbench

module tb_ibm;
  import bvx_pkg::*;

  localparam longint WATCHDOG_CYCLES = 1_500_000;
  localparam int LANES = 8;
  localparam int SETTLE = 3;

  // Packet as the model keeps it
  typedef struct {
    int id;
    int queue;
    int bytes;
    int cells;
    int tclass;
    int port;
    int adapter;
    int dst_lane;
    int src_lane;
    bit multicast;
    int group;
    longint submitted;
  } packet_t;

  // Packet being written by one host lane
  typedef struct {
    bit      busy;
    packet_t packet;
    int      written;
    int      allocated;
    int      slots[$];
    bit      no_buffer;
    int      drop;
  } lane_t;

  // Service request in flight
  typedef struct {
    int      queue;
    longint  budget;
    int      max_packets;
    longint  accepted;
    longint  remaining;
    int      served_packets;
    int      served_cells;
    longint  served_bytes;
    bit      in_packet;
    packet_t current;
    int      next_cell;
  } service_t;

  logic    clk = 1'b0;
  logic    rst_n;
  config_t cfg;
  logic [PAUSE_W-1:0] pause_out;
  logic    init_done;
  ibm_events_t events;

  bvx_hrx_ibm_if host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_enqueue_if enqueue (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_service_if service (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_service_done_if service_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_icell_if cells (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_ibm dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .host(host),
      .enqueue(enqueue),
      .service(service),
      .service_done(service_done),
      .cells(cells),
      .pause_out(pause_out),
      .init_done(init_done),
      .events(events)
  );

  // Test state
  int          passed = 0;
  int          failed = 0;
  longint      cycle = 0;
  int unsigned seed = 32'h1234_5678;
  packet_t     model                  [int]   [$];
  int          ready_queues           [    $];
  bit          in_service             [int];
  service_t    services               [    $];
  lane_t       lanes                  [LANES];
  int          next_id = 1;
  int          cell_size_bytes = 128;
  int          queue_set              [    $];
  int          send_percent = 90;
  int          request_percent = 80;
  int          ready_percent = 75;
  int          drop_percent = 10;
  int          max_bytes = 9216;
  int          min_bytes = 64;
  int          packets_to_send = 0;
  bit          single_cell = 1'b0;
  bit          full_budget = 1'b0;
  bit          draining = 1'b0;
  int          burst_max = 8;
  longint      cells_out = 0;
  int          phase_errors = 0;
  int          cover_same_queue = 0;
  int          cover_back_to_back = 0;
  int          cover_no_buffer = 0;
  int          cover_discarded = 0;
  int          cover_to_first = 0;
  int          cover_linked = 0;
  int          last_start_queue = -1;
  longint      last_start_cycle = -10;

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

  // Expected cell byte, from the packet number and position
  function automatic logic [7:0] data_byte(int id, int cell_number, int position);
    int unsigned mix;
    mix = id * 32'h9e37_79b1 + cell_number * 32'h85eb_ca6b + position * 32'hc2b2_ae35;
    return mix[23:16] ^ 8'(position);
  endfunction

  function automatic logic [SLOT_W-1:0] cell_data(int id, int cell_number);
    logic [SLOT_W-1:0] data;
    for (int position = 0; position < SLOT_BYTES; position++)
    data[8*position+:8] = data_byte(id, cell_number, position);
    return data;
  endfunction

  task automatic fail(string message);
    failed++;
    phase_errors++;
    if (failed < 20) $display("[tb_ibm] cycle %0d: FAIL %s", cycle, message);
    $fflush;
  endtask

  // Clock, cycle count and watchdog
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[tb_ibm] watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Coverage of colliding operations, seen inside the design
  always @(posedge clk) begin
    if (rst_n && dut.u_enqueue.stage_valid && dut.u_dequeue.act_valid &&
        (dut.u_enqueue.stage_queue == dut.u_dequeue.act.queue_id) &&
        (dut.u_dequeue.do_start || dut.u_dequeue.do_cell))
      cover_same_queue++;
    if (rst_n && dut.u_enqueue.stage_valid) begin
      if (dut.append.to_first) cover_to_first++;
      else cover_linked++;
    end
    if (rst_n && dut.u_dequeue.do_start) begin
      if ((dut.u_dequeue.act.queue_id == last_start_queue) && (last_start_cycle == cycle - 1))
        cover_back_to_back++;
      last_start_queue = dut.u_dequeue.act.queue_id;
      last_start_cycle = cycle;
    end
  end

  // Choose a packet for a lane
  function automatic packet_t new_packet(int lane);
    packet_t packet;
    packet.id = next_id++;
    packet.queue = queue_set[random_range(0, queue_set.size()-1)];
    if (single_cell) packet.bytes = random_range(min_bytes, cell_size_bytes);
    else if (chance(50)) packet.bytes = random_range(min_bytes, 600);
    else packet.bytes = random_range(min_bytes, max_bytes);
    packet.cells = (packet.bytes + cell_size_bytes - 1) / cell_size_bytes;
    packet.multicast = (packet.queue >= NUM_VOQS);
    packet.tclass = packet.multicast ? packet.queue - NUM_VOQS : packet.queue % NUM_CLASSES;
    packet.port = packet.multicast ? random_range(0, NUM_FPORTS - 1) : packet.queue / NUM_CLASSES;
    packet.adapter = random_range(0, NUM_ADAPTERS - 1);
    packet.dst_lane = random_range(0, NUM_LANES - 1);
    packet.src_lane = lane;
    packet.group = random_range(0, NUM_MC_GROUPS - 1);
    return packet;
  endfunction

  // Drive one host step: one cell of one lane
  task automatic drive_host();
    int lane;
    int cell_number;
    lane_t state;
    logic [SLOT_W-1:0] data;
    host.free_pop = 1'b0;
    host.bank_write = '0;
    host.link_valid = 1'b0;
    host.packet_valid = 1'b0;
    if (!host.ready || !chance(send_percent)) return;
    lane  = random_range(0, LANES - 1);
    state = lanes[lane];
    if (!state.busy) begin
      if (packets_to_send == 0) return;
      packets_to_send--;
      state.busy = 1'b1;
      state.packet = new_packet(lane);
      state.written = 0;
      state.allocated = 0;
      state.slots.delete();
      state.no_buffer = 1'b0;
      state.drop = chance(drop_percent) ? random_range(1, 5) : 0;
    end
    cell_number = state.written;

    // Take a slot unless the packet already lost one
    if (!state.no_buffer) begin
      if (host.free_valid) begin
        data = cell_data(state.packet.id, cell_number);
        host.free_pop = 1'b1;
        state.slots.push_back(int'(host.free_slot));
        state.allocated++;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          host.bank_write[bank] = 1'b1;
          host.bank_slot[bank]  = host.free_slot;
          host.bank_data[bank]  = data[bank*BANK_W+:BANK_W];
        end
        if (cell_number >= 2) begin
          host.link_valid = 1'b1;
          host.link_from = ISLOT_W'(state.slots[cell_number-2]);
          host.link_to = host.free_slot;
        end
      end else begin
        state.no_buffer = 1'b1;
        cover_no_buffer++;
      end
    end
    state.written++;

    // End the packet on its last cell
    if (state.written == state.packet.cells) begin
      host.packet_valid = 1'b1;
      host.packet = '0;
      host.packet.drop = state.no_buffer ? DROP_BUFFER : drop_reason_e'(state.drop);
      host.packet.head = (state.allocated > 0) ? ISLOT_W'(state.slots[0]) : '0;
      host.packet.tail = (state.allocated > 0) ? ISLOT_W'(state.slots[state.allocated-1]) : '0;
      host.packet_second = (state.allocated > 1) ? ISLOT_W'(state.slots[1]) : '0;
      host.packet.cells = (CELL_INDEX_W + 1)'(state.allocated);
      host.packet.bytes = PKT_LEN_W'(state.packet.bytes);
      host.packet.dst_port = FPORT_W'(state.packet.port);
      host.packet.dst_adapter = ADAPTER_W'(state.packet.adapter);
      host.packet.dst_lane = LANE_W'(state.packet.dst_lane);
      host.packet.tclass = CLASS_W'(state.packet.tclass);
      host.packet.src_lane = LANE_W'(state.packet.src_lane);
      host.packet.multicast = state.packet.multicast;
      host.packet.mc_group = MCGROUP_W'(state.packet.group);
      if (host.packet.drop == DROP_NONE) begin
        state.packet.submitted = cycle;
        model[state.packet.queue].push_back(state.packet);
        appended.push_back(state.packet);
        if (!in_service.exists(state.packet.queue) && !(state.packet.queue inside {ready_queues}))
          ready_queues.push_back(state.packet.queue);
      end else begin
        cover_discarded++;
      end
      state.busy = 1'b0;
    end
    lanes[lane] = state;
  endtask

  function automatic bit lanes_idle();
    foreach (lanes[lane]) if (lanes[lane].busy) return 1'b0;
    return 1'b1;
  endfunction

  // Offer a service request, mostly for a queue with packets
  task automatic drive_service();
    int queue;
    int pick;
    if (service.valid) return;
    if (!chance(request_percent)) return;
    if (draining && (ready_queues.size() == 0) && (packets_to_send == 0) && lanes_idle()) return;
    if ((ready_queues.size() > 0) && (full_budget || !chance(5))) begin
      pick  = chance(70) ? 0 : random_range(0, ready_queues.size() - 1);
      queue = ready_queues[pick];
      ready_queues.delete(pick);
    end else begin
      if (full_budget) return;
      queue = queue_set[random_range(0, queue_set.size()-1)];
      if (in_service.exists(queue)) return;
      foreach (ready_queues[index]) begin
        if (ready_queues[index] == queue) begin
          ready_queues.delete(index);
          break;
        end
      end
    end
    in_service[queue] = 1'b1;
    service.valid = 1'b1;
    service.queue_id = IQUEUE_W'(queue);
    case (full_budget ? 2 : random_range(
        0, 3
    ))
      0: service.budget = BALANCE_W'(random_range(1, 300));
      1: service.budget = BALANCE_W'(random_range(1, 20000));
      2: service.budget = '1;
      default: service.budget = BALANCE_W'(random_range(0, 3000));
    endcase
    service.max_packets = full_budget ?
        8'(burst_max) : (chance(3) ? 8'd0 : (chance(20) ? 8'd255 : 8'(random_range(1, burst_max))));
  endtask

  // Record an accepted request
  task automatic take_request();
    service_t entry;
    entry.queue = int'(service.queue_id);
    entry.budget = longint'(service.budget);
    entry.remaining = entry.budget;
    entry.max_packets = int'(service.max_packets);
    entry.accepted = cycle;
    entry.served_packets = 0;
    entry.served_cells = 0;
    entry.served_bytes = 0;
    entry.in_packet = 1'b0;
    entry.next_cell = 0;
    services.push_back(entry);
  endtask

  // Check one cell against the model
  task automatic check_cell();
    service_t entry;
    int expected_length;
    logic [SLOT_W-1:0] expected;
    if (services.size() == 0) begin
      fail("cell with no service in flight");
      return;
    end
    entry = services[0];
    if (int'(cells.info.queue_id) != entry.queue) begin
      fail($sformatf("cell for queue %0d while serving %0d", cells.info.queue_id, entry.queue));
      return;
    end
    if (!entry.in_packet) begin
      if (!cells.info.first) fail("packet does not start with a first cell");
      if (model[entry.queue].size() == 0) begin
        fail($sformatf("cell from queue %0d that holds no packet", entry.queue));
        return;
      end
      if (entry.remaining <= 0) fail("packet started with no budget left");
      if (entry.served_packets >= entry.max_packets) fail("packet started past max_packets");
      entry.current   = model[entry.queue].pop_front();
      entry.in_packet = 1'b1;
      entry.next_cell = 0;
      entry.served_packets++;
      entry.served_bytes += entry.current.bytes;
      entry.remaining -= entry.current.bytes;
    end
    expected_length = (entry.next_cell == entry.current.cells - 1) ?
        entry.current.bytes - entry.next_cell * cell_size_bytes : cell_size_bytes;
    if ((int'(cells.info.cell_index) != entry.next_cell) || (cells.info.first != (entry.next_cell == 0)) ||
        (cells.info.last != (entry.next_cell == entry.current.cells - 1)) ||
        (int'(cells.info.length) != expected_length) ||
        (int'(cells.info.packet_bytes) != entry.current.bytes) ||
        (int'(cells.info.tclass) != entry.current.tclass) ||
        (int'(cells.info.dst_port) != entry.current.port) ||
        (int'(cells.info.dst_adapter) != entry.current.adapter) ||
        (int'(cells.info.dst_lane) != entry.current.dst_lane) ||
        (cells.info.multicast != entry.current.multicast) ||
        (int'(cells.info.mc_group) != entry.current.group))
      fail($sformatf(
           "cell info of packet %0d cell %0d: index %0d first %0d last %0d length %0d bytes %0d",
           entry.current.id,
           entry.next_cell,
           cells.info.cell_index,
           cells.info.first,
           cells.info.last,
           cells.info.length,
           cells.info.packet_bytes
           ));
    expected = cell_data(entry.current.id, entry.next_cell);
    for (int position = 0; position < expected_length; position++) begin
      if (cells.data[8*position+:8] !== expected[8*position+:8]) begin
        fail($sformatf(
             "data of packet %0d cell %0d byte %0d", entry.current.id, entry.next_cell, position));
        break;
      end
    end
    entry.served_cells++;
    entry.next_cell++;
    if (entry.next_cell == entry.current.cells) entry.in_packet = 1'b0;
    services[0] = entry;
    cells_out++;
  endtask

  // Check one end of service against the model
  task automatic check_done();
    service_t entry;
    bit old_packet_left;
    if (services.size() == 0) begin
      fail("service_done with no request");
      return;
    end
    entry = services.pop_front();
    if (int'(service_done.queue_id) != entry.queue) fail("service_done out of request order");
    if (entry.in_packet) fail("service_done in the middle of a packet");
    if ((int'(service_done.packets) != entry.served_packets) ||
        (int'(service_done.cells) != entry.served_cells) ||
        (longint'(service_done.bytes) != (entry.served_bytes % (longint'(1) << BALANCE_W))))
      fail($sformatf(
           "service_done totals %0d/%0d/%0d, expected %0d/%0d/%0d",
           service_done.packets,
           service_done.cells,
           service_done.bytes,
           entry.served_packets,
           entry.served_cells,
           entry.served_bytes
           ));

    // Packets queued well before the request must have been taken while budget lasted
    old_packet_left = 1'b0;
    foreach (model[entry.queue][index]) begin
      if (model[entry.queue][index].submitted < entry.accepted - SETTLE) old_packet_left = 1'b1;
    end
    if (old_packet_left && (entry.remaining > 0) && (entry.served_packets < entry.max_packets))
      fail($sformatf("queue %0d left packets with budget and packets to spare", entry.queue));

    // Empty flag against the model
    if (service_done.empty && (model[entry.queue].size() > 0) &&
        (model[entry.queue][0].submitted < cycle - SETTLE))
      fail($sformatf("queue %0d reported empty with packets", entry.queue));
    if (!service_done.empty && (model[entry.queue].size() == 0))
      fail($sformatf("queue %0d reported not empty with none", entry.queue));
    in_service.delete(entry.queue);
    if (model[entry.queue].size() > 0) ready_queues.push_back(entry.queue);
  endtask

  // Enqueue events against the model
  int enqueue_events = 0;
  bit request_taken = 1'b0;
  int enqueued_events = 0;
  int discarded_events = 0;
  packet_t appended[$];

  // Enqueue events follow the good packets in order
  task automatic check_enqueue();
    packet_t packet;
    enqueue_events++;
    if (appended.size() == 0) begin
      fail("enqueue event with no packet");
      return;
    end
    packet = appended.pop_front();
    if ((int'(enqueue.queue_id) != packet.queue) || (int'(enqueue.bytes) != packet.bytes) ||
        (int'(enqueue.cells) != packet.cells) || (int'(enqueue.dst_adapter) != packet.adapter) ||
        (int'(enqueue.dst_lane) != packet.dst_lane))
      fail($sformatf(
           "enqueue event of packet %0d: queue %0d bytes %0d cells %0d",
           packet.id,
           enqueue.queue_id,
           enqueue.bytes,
           enqueue.cells
           ));
  endtask

  // One cycle of the testbench, driven at the falling edge and checked before the rising edge
  task automatic step();
    @(negedge clk);
    if (service.valid && request_taken) service.valid = 1'b0;
    request_taken = 1'b0;
    drive_host();
    drive_service();
    cells.ready = chance(ready_percent);
    #1;
    if (service.valid && service.ready) begin
      take_request();
      request_taken = 1'b1;
    end
    if (service_done.valid) check_done();
    if (cells.valid && cells.ready) check_cell();
    if (enqueue.valid) check_enqueue();
    if (events.packet_enqueued) enqueued_events++;
    if (events.packet_discarded) discarded_events++;
    if (pause_out != '0) fail("pause asserted");
  endtask

  function automatic int queued_packets();
    int total = 0;
    foreach (model[queue]) total += model[queue].size();
    return total;
  endfunction


  // Serve everything that is queued
  task automatic drain(string name);
    int guard = 0;
    send_percent = 90;
    draining = 1'b1;
    while (((packets_to_send > 0) || !lanes_idle() || (queued_packets() > 0) || (services.size() > 0) ||
            service.valid) && (guard < 400000)) begin
      step();
      guard++;
    end
    if (guard >= 400000) begin
      fail($sformatf(
           "%s did not drain: %0d packets, %0d services", name, queued_packets(), services.size()));
      foreach (services[index])
      $display(
          "[tb_ibm] waiting service for queue %0d budget %0d max %0d",
          services[index].queue,
          services[index].budget,
          services[index].max_packets
      );
    end
    repeat (20) step();
    draining = 1'b0;
  endtask

  task automatic finish_phase(string name);
    $fflush;
    if (phase_errors == 0) begin
      passed++;
      $display("[tb_ibm] %s: pass", name);
    end else begin
      $display("[tb_ibm] %s: %0d errors", name, phase_errors);
    end
    phase_errors = 0;
  endtask

  // Mixed traffic over a few queues
  task automatic run_mixed(string name, cell_size_e size, int count);
    cfg.cell_size   = size;
    cell_size_bytes = int'(cell_bytes(size));
    queue_set.delete();
    for (int index = 0; index < 6; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    queue_set.push_back(NUM_VOQS + random_range(0, NUM_MCQS - 1));
    queue_set.push_back(queue_set[0] ^ 1);
    single_cell = 1'b0;
    send_percent = 90;
    request_percent = 80;
    ready_percent = 75;
    drop_percent = 10;
    burst_max = 8;
    packets_to_send = count;
    $display("[tb_ibm] %s: %0d packets of up to %0d bytes, %0d-byte cells", name, count, max_bytes,
             cell_size_bytes);
    drain(name);
    finish_phase(name);
  endtask

  // One-cell packets at one per cycle, measured on the output
  task automatic run_rate(string name, int queues, int burst, int minimum_permille);
    longint start_cells;
    longint start_cycle;
    int permille;
    cfg.cell_size   = CELL_SIZE_128;
    cell_size_bytes = 128;
    queue_set.delete();
    for (int index = 0; index < queues; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    single_cell = 1'b1;
    send_percent = 100;
    request_percent = 100;
    ready_percent = 100;
    drop_percent = 0;
    burst_max = burst;
    full_budget = 1'b1;
    packets_to_send = 6000;
    repeat (500) step();
    start_cells = cells_out;
    start_cycle = cycle;
    repeat (4000) step();
    permille = int'((cells_out - start_cells) * 1000 / (cycle - start_cycle));
    $display("[tb_ibm] %s: %0d cells per 1000 cycles", name, permille);
    if (permille < minimum_permille)
      fail($sformatf("%s rate %0d below %0d", name, permille, minimum_permille));
    full_budget = 1'b0;
    drain(name);
    finish_phase(name);
  endtask

  // Reset under traffic, then traffic from the first cycle after reset
  task automatic run_reset();
    longint released;
    cfg.cell_size   = CELL_SIZE_192;
    cell_size_bytes = 192;
    queue_set.delete();
    for (int index = 0; index < 8; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    single_cell = 1'b0;
    send_percent = 90;
    request_percent = 80;
    ready_percent = 70;
    drop_percent = 10;
    packets_to_send = 100000;
    $display("[tb_ibm] reset under traffic");
    repeat (3000) step();
    @(negedge clk);
    rst_n = 1'b0;
    service.valid = 1'b0;
    host.free_pop = 1'b0;
    host.bank_write = '0;
    host.link_valid = 1'b0;
    host.packet_valid = 1'b0;
    model.delete();
    ready_queues.delete();
    in_service.delete();
    services.delete();
    appended.delete();
    request_taken = 1'b0;
    foreach (lanes[lane]) lanes[lane].busy = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    released = cycle;

    // Offer a request and packets in the first cycle after reset
    packets_to_send = 1500;
    request_percent = 100;
    while (!init_done) begin
      step();
      if ((services.size() > 0) && !init_done) fail("request taken before the free list was ready");
    end
    $display("[tb_ibm] initialized %0d cycles after reset", cycle - released);
    if (cycle - released > INIT_CYCLES) fail("initialization longer than INIT_CYCLES");
    request_percent = 80;
    drain("reset under traffic");
    finish_phase("reset under traffic");
  endtask

  // Fill the buffer with no service, then drain it
  task automatic run_exhaustion();
    int guard = 0;
    cfg.cell_size   = CELL_SIZE_256;
    cell_size_bytes = 256;
    queue_set.delete();
    for (int index = 0; index < 16; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    single_cell = 1'b0;
    send_percent = 100;
    request_percent = 0;
    drop_percent = 5;
    packets_to_send = 100000;
    $display("[tb_ibm] exhaustion: filling the buffer with no service");
    while ((cover_no_buffer < 20) && (guard < 200000)) begin
      step();
      guard++;
    end
    if (cover_no_buffer < 20) fail("free list never ran out");
    packets_to_send = 200;
    repeat (200) step();
    request_percent = 90;
    ready_percent   = 60;
    drain("exhaustion");
    finish_phase("exhaustion");
  endtask

  // Every slot must be back on the free list, each once
  task automatic check_free_list();
    bit seen[ING_SLOTS];
    int count = 0;
    int idle = 0;
    host.bank_write   = '0;
    host.link_valid   = 1'b0;
    host.packet_valid = 1'b0;
    while (idle < 20) begin
      @(negedge clk);
      host.free_pop = host.free_valid;
      if (host.free_valid) begin
        if (seen[host.free_slot])
          fail($sformatf("slot %0d on the free list twice", host.free_slot));
        seen[host.free_slot] = 1'b1;
        count++;
        idle = 0;
      end else begin
        idle++;
      end
    end
    @(negedge clk);
    host.free_pop = 1'b0;
    $display("[tb_ibm] free list holds %0d slots", count);
    if (count != ING_SLOTS) fail($sformatf("free list holds %0d slots", count));
    finish_phase("free list complete");
  endtask

  initial begin
    cfg = '0;
    cfg.num_classes = 4'd8;
    cfg.max_packet = PKT_LEN_W'(MAX_PACKET);
    host.free_pop = 1'b0;
    host.bank_write = '0;
    host.bank_slot = '0;
    host.bank_data = '0;
    host.link_valid = 1'b0;
    host.link_from = '0;
    host.link_to = '0;
    host.packet_valid = 1'b0;
    host.packet = '0;
    host.packet_second = '0;
    service.valid = 1'b0;
    service.queue_id = '0;
    service.budget = '0;
    service.max_packets = '0;
    cells.ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("[tb_ibm] reset released, waiting for the free list");
    while (!init_done) @(negedge clk);
    $display("[tb_ibm] initialized after %0d cycles", cycle);
    if (cycle > INIT_CYCLES) fail("initialization longer than INIT_CYCLES");
    cfg.run = 1'b1;

    run_mixed("mixed 128", CELL_SIZE_128, 3000);
    run_mixed("mixed 192", CELL_SIZE_192, 3000);
    run_mixed("mixed 256", CELL_SIZE_256, 3000);
    run_rate("one queue at one cell per cycle", 1, 255, 950);
    run_rate("many queues at one cell per cycle", 4096, 1, 950);
    run_rate("two queues at one cell per cycle", 2, 255, 950);
    run_exhaustion();

    // Coverage of the cases the plan names
    $display(
        "[tb_ibm] cover: same queue enqueue and dequeue %0d, back-to-back starts %0d, no buffer %0d",
        cover_same_queue, cover_back_to_back, cover_no_buffer);
    $display("[tb_ibm] cover: dropped chains %0d, first-of-sublist appends %0d, linked appends %0d",
             cover_discarded, cover_to_first, cover_linked);
    if ((cover_same_queue == 0) || (cover_back_to_back == 0) || (cover_no_buffer == 0) ||
        (cover_discarded == 0) || (cover_to_first == 0) || (cover_linked == 0))
      fail("a cover point was never reached");
    if (enqueue_events != cover_to_first + cover_linked) fail("enqueue events differ from appends");
    if (enqueued_events != enqueue_events) fail("packet_enqueued events differ from appends");
    if (discarded_events != cover_discarded)
      fail($sformatf(
           "%0d packet_discarded events for %0d dropped packets", discarded_events, cover_discarded
           ));
    finish_phase("cover points");

    run_reset();

    check_free_list();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

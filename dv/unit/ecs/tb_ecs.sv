// Credit scheduler testbench

module tb_ecs;
  import bvx_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int WHEEL = 4096;
  localparam longint TOTAL_RANGE = 64'd1 << TOTAL_W;
  localparam int CAPACITY = EGR_SLOTS;

  logic                 clk = 1'b0;
  logic                 rst_n;
  config_t              cfg;
  logic [NUM_LINKS-1:0] link_rx_busy;
  ecs_events_t          events;
  int                   passed = 0;
  int                   failed = 0;
  longint               cycle = 0;
  longint               test_start = 0;

  bvx_msg_if status_in (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_msg_if grant_out (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_egress_status_if status (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if peer_reset (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_ecs dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .status_in(status_in),
      .grant_out(grant_out),
      .status(status),
      .link_rx_busy(link_rx_busy),
      .peer_reset(peer_reset),
      .events(events)
  );

  always #1 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - test_start == WATCHDOG_CYCLES) begin
      $display("watchdog: test running for %0d cycles at cycle %0d", WATCHDOG_CYCLES, cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Peer restart requests, idle unless a test drives them
  initial begin
    peer_reset.request = 1'b0;
    peer_reset.adapter = '0;
    peer_reset.open    = '1;
  end

  // Result bookkeeping
  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Seeded random numbers
  int unsigned seed = 32'h1234_5678;

  function automatic int unsigned random_word();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed ^ (seed >> 15);
  endfunction

  function automatic int random_below(int limit);
    return (limit <= 1) ? 0 : int'(random_word() % limit);
  endfunction

  function automatic int random_range(int low, int high);
    return low + random_below(high - low + 1);
  endfunction

  // Modular totals
  function automatic logic [TOTAL_W-1:0] wire_total(longint value);
    return TOTAL_W'(value % TOTAL_RANGE);
  endfunction

  function automatic int cell_size_bytes(cell_size_e size);
    return (size == CELL_SIZE_192) ? 192 : (size == CELL_SIZE_256) ? 256 : 128;
  endfunction

  function automatic int cells_of(int bytes);
    int size;
    size = cell_size_bytes(cfg.cell_size);
    return (bytes + size - 1) / size;
  endfunction

  function automatic int credit_of();
    return 512 << cfg.credit_size;
  endfunction

  function automatic int flow_of(int lane, int tclass, int source);
    return lane * NUM_CLASSES * NUM_ADAPTERS + tclass * NUM_ADAPTERS + source;
  endfunction

  function automatic int port_of(int flow);
    return ((flow % NUM_ADAPTERS) * 4 + (flow / (NUM_CLASSES * NUM_ADAPTERS))) % NUM_FPORTS;
  endfunction

  // Source adapter model, one VOQ per flow
  longint queued_bytes[NUM_FLOWS];
  longint queued_cells[NUM_FLOWS];
  longint dequeued_bytes[NUM_FLOWS];
  longint dequeued_cells[NUM_FLOWS];
  longint sent_bytes[NUM_FLOWS];
  longint aged_bytes[NUM_FLOWS];
  longint granted_bytes[NUM_FLOWS];
  longint echo_cells[NUM_FLOWS];
  longint idle_since[NUM_FLOWS];
  longint last_status[NUM_FLOWS];
  int     packets[NUM_FLOWS][$];
  bit     in_use[NUM_FLOWS];
  int     used_flows[$];
  bit     status_pending[NUM_FLOWS];
  int     status_queue[$];
  peer_message_t raw_queue[$];
  longint status_sent;
  bit     sources_send;
  int     aging_time;
  int     refresh_time;
  int     stale_percent;

  // Snapshot of an earlier flow status, replayed as a duplicate or stale message
  peer_message_t old_status[NUM_FLOWS];
  bit            old_valid[NUM_FLOWS];

  // Destination view kept by the testbench
  longint arrived_bytes[NUM_FLOWS];
  longint lost_bytes[NUM_FLOWS];
  int     lose_cell[NUM_FLOWS];
  int     drop_status_percent;
  longint statuses_dropped;
  longint grants[NUM_FLOWS];
  longint answers[NUM_FLOWS];
  longint total_grants;
  longint stale_seen;
  longint front_picks;

  // Cells in flight and the buffer
  typedef struct {
    int     flow;
    int     bytes;
    longint packet;
  } cell_t;

  cell_t  wheel[WHEEL][$];
  cell_t  ready_cells[$];
  int     packet_remaining[longint];
  int     packet_flow[longint];
  int     packet_cells[longint];
  int     lost_cells[longint];
  longint next_packet;
  int     occupancy;
  int     queue_occupancy[NUM_EQUEUES];
  int     drain_backlog[NUM_EQUEUES];
  int     drain_interval;
  bit     drain_paused;
  int     flight_base;
  int     flight_skew;
  int     peak_occupancy;
  int     grant_ready_percent;
  int     busy_period;
  bit     occupancy_failed;

  // Clear the testbench state
  task automatic clear_model();
    foreach (used_flows[index]) begin
      int flow;
      flow = used_flows[index];
      queued_bytes[flow]   = 0;
      queued_cells[flow]   = 0;
      dequeued_bytes[flow] = 0;
      dequeued_cells[flow] = 0;
      sent_bytes[flow]     = 0;
      aged_bytes[flow]     = 0;
      granted_bytes[flow]  = 0;
      echo_cells[flow]     = 0;
      idle_since[flow]     = -1;
      last_status[flow]    = 0;
      packets[flow].delete();
      in_use[flow]         = 1'b0;
      status_pending[flow] = 1'b0;
      old_valid[flow]      = 1'b0;
      arrived_bytes[flow]  = 0;
      lost_bytes[flow]     = 0;
      lose_cell[flow]      = -1;
      grants[flow]         = 0;
      answers[flow]        = 0;
    end
    used_flows.delete();
    status_queue.delete();
    raw_queue.delete();
    status_sent = 0;
    for (int slot = 0; slot < WHEEL; slot++) wheel[slot].delete();
    ready_cells.delete();
    packet_remaining.delete();
    packet_flow.delete();
    packet_cells.delete();
    lost_cells.delete();
    next_packet      = 0;
    occupancy        = 0;
    peak_occupancy   = 0;
    occupancy_failed = 1'b0;
    for (int index = 0; index < NUM_EQUEUES; index++) begin
      queue_occupancy[index] = 0;
      drain_backlog[index]   = 0;
    end
    total_grants     = 0;
    stale_seen       = 0;
    front_picks      = 0;
    statuses_dropped = 0;
  endtask

  initial begin
    foreach (lose_cell[index]) lose_cell[index] = -1;
  end

  task automatic use_flow(int flow);
    if (!in_use[flow]) begin
      in_use[flow]     = 1'b1;
      idle_since[flow] = -1;
      used_flows.push_back(flow);
    end
  endtask

  function automatic longint balance_of(int flow);
    return granted_bytes[flow] - dequeued_bytes[flow] - aged_bytes[flow];
  endfunction

  function automatic bit needy(int flow);
    return queued_bytes[flow] + aged_bytes[flow] > granted_bytes[flow];
  endfunction

  function automatic bit head_covered(int flow);
    return (packets[flow].size() != 0)
        && (dequeued_cells[flow] + cells_of(packets[flow][0]) <= echo_cells[flow]);
  endfunction

  task automatic request_status(int flow);
    if (!status_pending[flow]) begin
      status_pending[flow] = 1'b1;
      status_queue.push_back(flow);
    end
  endtask

  // Append packets to a VOQ
  task automatic append_packet(int flow, int bytes);
    use_flow(flow);
    packets[flow].push_back(bytes);
    queued_bytes[flow] += bytes;
    queued_cells[flow] += cells_of(bytes);
    request_status(flow);
  endtask

  function automatic peer_message_t status_message(int flow);
    peer_message_t message;
    message                            = '0;
    message.peer                       = ADAPTER_W'(flow % NUM_ADAPTERS);
    message.message.msg_type           = MSG_FLOW_STATUS;
    message.message.port               = FPORT_W'(port_of(flow));
    message.message.tclass             = CLASS_W'((flow / NUM_ADAPTERS) % NUM_CLASSES);
    message.message.total0             = wire_total(queued_bytes[flow]);
    message.message.total1             = wire_total(queued_cells[flow]);
    message.message.total2             = wire_total(sent_bytes[flow]);
    message.message.total3             = wire_total(aged_bytes[flow]);
    message.message.reserved[LANE_W-1:0] = LANE_W'(flow / (NUM_CLASSES * NUM_ADAPTERS));
    return message;
  endfunction

  // Take a grant message at the source
  task automatic take_grant(peer_message_t message);
    int     flow;
    int     lane;
    longint previous;
    longint offered;
    longint difference;
    lane = -1;
    for (int candidate = 0; candidate < NUM_LANES; candidate++) begin
      int probe;
      probe = flow_of(candidate, int'(message.message.tclass), int'(message.peer));
      if (in_use[probe] && (port_of(probe) == int'(message.message.port))) lane = candidate;
    end
    if (lane < 0) begin
      check(1'b0, $sformatf("grant for an unknown flow, peer %0d port %0d class %0d", message.peer,
                            message.message.port, message.message.tclass));
      return;
    end
    flow       = flow_of(lane, int'(message.message.tclass), int'(message.peer));
    previous   = granted_bytes[flow];
    offered    = longint'(message.message.total0);
    difference = (offered - (previous % TOTAL_RANGE) + TOTAL_RANGE) % TOTAL_RANGE;
    if (difference == 0 || difference >= TOTAL_RANGE / 2) begin
      answers[flow]++;
      if (difference != 0) check(1'b0, $sformatf("flow %0d: grant total went back", flow));
      if (balance_of(flow) <= 0) request_status(flow);
    end else begin
      if (difference != credit_of()) begin
        check(1'b0, $sformatf("flow %0d: grant advanced by %0d, credit is %0d", flow, difference, credit_of()));
      end
      if (!(queued_bytes[flow] + aged_bytes[flow] > previous)) begin
        check(1'b0, $sformatf("flow %0d: granted while queued %0d plus aged %0d covered by %0d", flow,
                              queued_bytes[flow], aged_bytes[flow], previous));
      end
      granted_bytes[flow] = previous + difference;
      grants[flow]++;
      total_grants++;
    end
    begin
      longint echo_offered;
      longint echo_step;
      echo_offered = longint'(message.message.total1);
      echo_step = (echo_offered - (echo_cells[flow] % TOTAL_RANGE) + TOTAL_RANGE) % TOTAL_RANGE;
      if (echo_step != 0 && echo_step < TOTAL_RANGE / 2) echo_cells[flow] += echo_step;
      if (echo_cells[flow] > queued_cells[flow]) begin
        check(1'b0, $sformatf("flow %0d: echo %0d beyond reported cells %0d", flow, echo_cells[flow],
                              queued_cells[flow]));
      end
    end
  endtask

  // Cells of a packet that the fabric lost
  function automatic int lost_in_packet(longint packet);
    return lost_cells.exists(packet) ? lost_cells[packet] : 0;
  endfunction

  // Send the head packet of a VOQ into the fabric
  task automatic send_packet(int flow);
    int     bytes;
    int     size;
    int     cells;
    longint packet;
    bytes = packets[flow].pop_front();
    size  = cell_size_bytes(cfg.cell_size);
    cells = cells_of(bytes);
    dequeued_bytes[flow] += bytes;
    dequeued_cells[flow] += cells;
    sent_bytes[flow] += bytes;
    packet = next_packet++;
    packet_remaining[packet] = cells;
    packet_flow[packet] = flow;
    packet_cells[packet] = cells;
    for (int index = 0; index < cells; index++) begin
      cell_t item;
      int    delay;
      item.flow   = flow;
      item.bytes  = (index == cells - 1) ? bytes - size * (cells - 1) : size;
      item.packet = packet;
      delay = flight_base + random_below(flight_skew + 1) + index;
      if (lose_cell[flow] == 0) begin
        lost_bytes[flow] += item.bytes;
        lost_cells[packet] = lost_in_packet(packet) + 1;
        packet_remaining[packet]--;
        if (packet_remaining[packet] == 0) begin
          packet_remaining.delete(packet);
          packet_flow.delete(packet);
          packet_cells.delete(packet);
        end
      end else begin
        wheel[int'((cycle + delay) % WHEEL)].push_back(item);
      end
      if (lose_cell[flow] >= 0) lose_cell[flow]--;
    end
    if (balance_of(flow) <= 0) request_status(flow);
  endtask

  // Step every source once per cycle
  task automatic step_sources();
    foreach (used_flows[index]) begin
      int flow;
      flow = used_flows[index];
      if (sources_send && balance_of(flow) > 0 && head_covered(flow)) send_packet(flow);
      if (packets[flow].size() == 0 && balance_of(flow) > 0) begin
        if (idle_since[flow] < 0) idle_since[flow] = cycle;
        else if (aging_time > 0 && cycle - idle_since[flow] >= aging_time) begin
          aged_bytes[flow] += balance_of(flow);
          idle_since[flow] = -1;
          request_status(flow);
        end
      end else begin
        idle_since[flow] = -1;
      end
      if (refresh_time > 0 && cycle - last_status[flow] >= refresh_time
          && (needy(flow) || (balance_of(flow) > 0 && packets[flow].size() != 0 && !head_covered(flow)))) begin
        request_status(flow);
      end
    end
  endtask

  // Drain complete packets from the buffer
  task automatic step_buffer();
    cell_t item;
    for (int slot = 0; slot < wheel[int'(cycle % WHEEL)].size(); slot++) begin
      ready_cells.push_back(wheel[int'(cycle % WHEEL)][slot]);
    end
    wheel[int'(cycle % WHEEL)].delete();
    if (!drain_paused && (cycle % drain_interval == 0)) begin
      for (int index = 0; index < NUM_EQUEUES; index++) begin
        if (drain_backlog[index] > 0) begin
          drain_backlog[index]--;
          queue_occupancy[index]--;
          occupancy--;
        end
      end
    end
  endtask

  task automatic admit_cell(cell_t item);
    int equeue;
    equeue = item.flow / NUM_ADAPTERS;
    arrived_bytes[item.flow] += item.bytes;
    occupancy++;
    queue_occupancy[equeue]++;
    if (occupancy > peak_occupancy) peak_occupancy = occupancy;
    if (occupancy > CAPACITY && !occupancy_failed) begin
      occupancy_failed = 1'b1;
      check(1'b0, $sformatf("buffer overflow, %0d slots occupied", occupancy));
    end
    packet_remaining[item.packet]--;
    if (packet_remaining[item.packet] == 0) begin
      drain_backlog[equeue] += packet_cells[item.packet] - lost_in_packet(item.packet);
      lost_cells.delete(item.packet);
      packet_remaining.delete(item.packet);
      packet_flow.delete(item.packet);
      packet_cells.delete(item.packet);
    end
  endtask

  // Drive the scheduler inputs every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      status_in.valid      <= 1'b0;
      status_in.message    <= '0;
      grant_out.ready      <= 1'b0;
      status.arrival_valid <= 1'b0;
      status.arrival_flow  <= '0;
      status.arrival_bytes <= '0;
      status.arrival_multicast <= 1'b0;
      status.skip_valid    <= 1'b0;
      status.skip_source   <= '0;
      status.queue_slots   <= '0;
      status.total_slots   <= '0;
      status.admission_stall <= 1'b0;
      link_rx_busy         <= '0;
    end else begin
      // Take grant messages
      if (grant_out.valid && grant_out.ready) take_grant(grant_out.message);
      grant_out.ready <= random_below(100) < grant_ready_percent;

      // Count stale status
      if (events.status_stale) stale_seen++;

      // Count strict sources put at the head of a list in the cycle the list is picked
      if (dut.u_sched.load && dut.u_sched.append && dut.u_sched.append_front
          && (dut.u_sched.append_queue == dut.u_sched.issue_queue)) begin
        front_picks++;
      end

      // Present flow status
      if (status_in.valid && status_in.ready) status_in.valid <= 1'b0;
      if (status_in.valid && status_in.ready) status_sent++;
      if (!(status_in.valid && !status_in.ready) && raw_queue.size() != 0) begin
        status_in.message <= raw_queue.pop_front();
        status_in.valid   <= 1'b1;
      end else if (!(status_in.valid && !status_in.ready)) begin
        if (status_queue.size() != 0 && random_below(100) >= 10) begin
          int flow;
          flow = status_queue.pop_front();
          status_pending[flow] = 1'b0;
          last_status[flow] = cycle;
          if (random_below(100) < drop_status_percent) begin
            statuses_dropped++;
            status_in.valid <= 1'b0;
          end else if (old_valid[flow] && random_below(100) < stale_percent) begin
            status_in.message <= old_status[flow];
            status_in.valid   <= 1'b1;
            request_status(flow);
          end else begin
            status_in.message <= status_message(flow);
            if (random_below(100) < 30) begin
              old_status[flow] = status_message(flow);
              old_valid[flow]  = 1'b1;
            end
            status_in.valid <= 1'b1;
          end
        end
      end

      // Sources and fabric
      if (cfg.run) begin
        step_sources();
        step_buffer();
      end

      // Present one arrival
      if (ready_cells.size() != 0) begin
        cell_t item;
        item = ready_cells.pop_front();
        admit_cell(item);
        status.arrival_valid <= 1'b1;
        status.arrival_flow  <= FLOW_W'(item.flow);
        status.arrival_bytes <= CELL_LEN_W'(item.bytes);
      end else begin
        status.arrival_valid <= 1'b0;
      end
      status.arrival_multicast <= 1'b0;

      // Report occupancy
      status.total_slots <= ECOUNT_W'(occupancy);
      for (int index = 0; index < NUM_EQUEUES; index++) begin
        status.queue_slots[index] <= ECOUNT_W'(queue_occupancy[index]);
      end

      // Hold link receive buffers busy to pace grants
      link_rx_busy <= (busy_period > 1 && (cycle % busy_period) != 0) ? NUM_LINKS'(1) : '0;

      // Occupancy plus reservation stays within the buffer
      if (occupancy + int'(dut.u_reserve.reserved_total) > CAPACITY + 16 && !occupancy_failed) begin
        occupancy_failed = 1'b1;
        check(1'b0, $sformatf("occupancy %0d plus reservation %0d beyond the buffer", occupancy,
                              dut.u_reserve.reserved_total));
      end
    end
  end

  // Configuration
  task automatic default_config();
    cfg                     = '0;
    cfg.adapter_id          = ADAPTER_W'(5);
    cfg.num_classes         = 4'd8;
    cfg.cell_size           = CELL_SIZE_128;
    cfg.credit_size         = CREDIT_512;
    cfg.max_packet          = PKT_LEN_W'(9216);
    cfg.ecs_port_strict     = '0;
    cfg.ecs_class_strict    = '0;
    for (int index = 0; index < NUM_LANES; index++) cfg.ecs_port_quantum[12*index+:12] = 12'd1024;
    for (int index = 0; index < NUM_CLASSES; index++) cfg.ecs_class_quantum[12*index+:12] = 12'd1024;
    cfg.ecs_source_quantum  = 12'd1024;
    cfg.ecs_flow_quota      = 16'h4000;
    cfg.ecs_queue_threshold = ECOUNT_W'(2048);
    cfg.ecs_slow_threshold  = ECOUNT_W'(6144);
    cfg.ecs_stop_threshold  = ECOUNT_W'(7680);
    cfg.ecs_overspeed       = 8'd16;
    cfg.ecs_link_slow       = 5'd1;
    cfg.ecs_link_stop       = 5'd1;
    cfg.ero_skew_timeout    = 16'd2000;
    cfg.vca_refresh_time    = 16'd1000;
    sources_send            = 1'b1;
    aging_time              = 400;
    refresh_time            = 2000;
    stale_percent           = 0;
    drop_status_percent     = 0;
    drain_interval          = 1;
    drain_paused            = 1'b0;
    flight_base             = 40;
    flight_skew             = 60;
    grant_ready_percent     = 100;
    busy_period             = 0;
  endtask

  // Reset the unit and wait for the run
  task automatic restart();
    test_start = cycle;
    peer_reset.request = 1'b0;
    peer_reset.open    = '1;
    cfg.run = 1'b0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    clear_model();
    rst_n = 1'b1;
    repeat (INIT_CYCLES) @(posedge clk);
    cfg.run = 1'b1;
    @(posedge clk);
  endtask

  // Wait until nothing is in flight
  task automatic settle(int quiet_cycles, longint limit);
    longint start;
    int     quiet;
    start = cycle;
    quiet = 0;
    while (quiet < quiet_cycles && cycle - start < limit) begin
      @(posedge clk);
      if (status_queue.size() == 0 && raw_queue.size() == 0 && ready_cells.size() == 0 && packet_remaining.size() == 0
          && !status_in.valid && !grant_out.valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < quiet_cycles) check(1'b0, $sformatf("traffic did not settle within %0d cycles", limit));
  endtask

  // Wait until every packet has been sent and has arrived or been lost
  function automatic bit all_delivered();
    foreach (used_flows[index]) begin
      int flow;
      flow = used_flows[index];
      if (packets[flow].size() != 0 || arrived_bytes[flow] + lost_bytes[flow] != sent_bytes[flow]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_delivered(longint limit);
    longint start;
    start = cycle;
    while (!all_delivered() && cycle - start < limit) repeat (100) @(posedge clk);
  endtask

  // Check the end state of every used flow against the protocol rules
  task automatic check_drained(string name);
    int bad_grant;
    int bad_delivery;
    bad_grant    = 0;
    bad_delivery = 0;
    foreach (used_flows[index]) begin
      int     flow;
      longint need;
      flow = used_flows[index];
      need = queued_bytes[flow] + aged_bytes[flow];
      if (sources_send && (packets[flow].size() != 0 || arrived_bytes[flow] + lost_bytes[flow] != sent_bytes[flow])) begin
        if (bad_delivery < 4) begin
          $display("  flow %0d: %0d packets waiting, sent %0d, arrived %0d, granted %0d, queued %0d, aged %0d",
                   flow, packets[flow].size(), sent_bytes[flow], arrived_bytes[flow], granted_bytes[flow],
                   queued_bytes[flow], aged_bytes[flow]);
        end
        bad_delivery++;
      end
      if (!(granted_bytes[flow] >= need && granted_bytes[flow] - credit_of() < need)) begin
        if (bad_grant < 4) begin
          $display("  flow %0d: granted %0d for queued %0d plus aged %0d", flow, granted_bytes[flow],
                   queued_bytes[flow], aged_bytes[flow]);
        end
        bad_grant++;
      end
    end
    check(bad_delivery == 0, $sformatf("%s: %0d flows did not deliver every packet", name, bad_delivery));
    check(bad_grant == 0, $sformatf("%s: %0d flows granted outside the active rule", name, bad_grant));
  endtask

  // Read a flow entry from the live bank of its table. A live word counts as zero until it is
  // first written, and each word holds the live bits of two entries, as the wrapper groups a
  // table of 2,048 entries.
  localparam int LiveWord = 2;

  if (bvx_ecs_pkg::FLOW_BANKS != 4 || bvx_ecs_pkg::BANK_FLOWS != 2048) begin : g_bank_count
    $fatal(1, "peek_flow reads four flow table banks of 2,048 entries");
  end

  function automatic bvx_ecs_pkg::flow_entry_t peek_flow(int flow);
    int index;
    int word;
    bit [3:0] live;
    bvx_ecs_pkg::flow_entry_t first[4];
    bvx_ecs_pkg::flow_entry_t second[4];
    index = flow / bvx_ecs_pkg::FLOW_BANKS;
    word  = index / LiveWord;
    live[0] = dut.g_bank[0].u_flows.u_table.g_two_bank.word_valid[word]
           && dut.g_bank[0].u_flows.u_table.g_two_bank.live[word][index%LiveWord];
    live[1] = dut.g_bank[1].u_flows.u_table.g_two_bank.word_valid[word]
           && dut.g_bank[1].u_flows.u_table.g_two_bank.live[word][index%LiveWord];
    live[2] = dut.g_bank[2].u_flows.u_table.g_two_bank.word_valid[word]
           && dut.g_bank[2].u_flows.u_table.g_two_bank.live[word][index%LiveWord];
    live[3] = dut.g_bank[3].u_flows.u_table.g_two_bank.word_valid[word]
           && dut.g_bank[3].u_flows.u_table.g_two_bank.live[word][index%LiveWord];
    first[0]  = dut.g_bank[0].u_flows.u_table.g_two_bank.g_bank[0].u_bank.memory[index];
    second[0] = dut.g_bank[0].u_flows.u_table.g_two_bank.g_bank[1].u_bank.memory[index];
    first[1]  = dut.g_bank[1].u_flows.u_table.g_two_bank.g_bank[0].u_bank.memory[index];
    second[1] = dut.g_bank[1].u_flows.u_table.g_two_bank.g_bank[1].u_bank.memory[index];
    first[2]  = dut.g_bank[2].u_flows.u_table.g_two_bank.g_bank[0].u_bank.memory[index];
    second[2] = dut.g_bank[2].u_flows.u_table.g_two_bank.g_bank[1].u_bank.memory[index];
    first[3]  = dut.g_bank[3].u_flows.u_table.g_two_bank.g_bank[0].u_bank.memory[index];
    second[3] = dut.g_bank[3].u_flows.u_table.g_two_bank.g_bank[1].u_bank.memory[index];
    return live[flow%4] ? second[flow%4] : first[flow%4];
  endfunction

  task automatic show_flow(int flow);
    bvx_ecs_pkg::flow_entry_t entry;
    entry = peek_flow(flow);
    $display("  flow %0d: listed %b, open %b, granted %0d, echo %0d, slots %0d, reserved %0d, queued %0d, sent %0d, aged %0d, arrived %0d, written off %0d",
             flow, entry.credit.listed, entry.credit.open, entry.credit.granted_bytes, entry.credit.echo_cells,
             entry.credit.credit_slots, entry.credit.reservation, entry.report.queued_bytes, entry.report.sent_bytes,
             entry.report.aged_bytes, entry.report.arrived_bytes, entry.report.written_off);
  endtask

  task automatic show_open_flows();
    foreach (used_flows[index]) begin
      int flow;
      bvx_ecs_pkg::flow_entry_t entry;
      flow = used_flows[index];
      entry = peek_flow(flow);
      if (entry.credit.open || entry.credit.reservation != 0) begin
        $display("  open flow %0d: reservation %0d slots %0d echo %0d arrived cells %0d granted %0d sent %0d aged %0d arrived %0d written off %0d mark %0d/%0d queued %0d/%0d tb lost %0d tb aged %0d tb sent %0d",
                 flow, entry.credit.reservation, entry.credit.credit_slots, entry.credit.echo_cells,
                 entry.report.arrived_cells, entry.credit.granted_bytes, entry.report.sent_bytes,
                 entry.report.aged_bytes, entry.report.arrived_bytes, entry.report.written_off,
                 entry.report.mark_valid, entry.report.mark_sent, entry.report.queued_bytes, entry.report.queued_cells,
                 lost_bytes[flow], aged_bytes[flow], sent_bytes[flow]);
      end
    end
  endtask

  task automatic show_lists();
    $display("  occupancy %0d, committed %0d, reserved %0d, scheduler enabled %b, slow %b", occupancy,
             dut.u_reserve.committed, dut.u_reserve.reserved_total, dut.u_sched.enable, dut.u_sched.slow);
    for (int index = 0; index < NUM_EQUEUES; index++) begin
      if (dut.u_sched.count[index] != 0 || dut.u_sched.busy[index]) begin
        $display("  list %0d: %0d flows, head %0d, busy %b, stalled %b, open %b, class deficit %0d",
                 index, dut.u_sched.count[index], dut.u_sched.head[index], dut.u_sched.busy[index],
                 dut.u_sched.stalled[index], dut.u_sched.queue_open[index], dut.u_sched.class_deficit[index]);
        show_flow(index * NUM_ADAPTERS + int'(dut.u_sched.head[index]));
      end
    end
  endtask

  task automatic check_released(string name);
    if (dut.u_reserve.waiting != '0) show_lists();
    if (dut.u_reserve.reserved_total != '0) show_open_flows();
    check(dut.u_reserve.reserved_total == '0,
          $sformatf("%s: %0d slots still reserved", name, dut.u_reserve.reserved_total));
    check(dut.u_reserve.waiting == '0, $sformatf("%s: %0d flows still waiting", name, dut.u_reserve.waiting));
  endtask

  // Send one flow status by hand
  task automatic send_status(int flow, longint queued, longint cells, longint sent, longint aged);
    use_flow(flow);
    queued_bytes[flow] = queued;
    queued_cells[flow] = cells;
    sent_bytes[flow]   = sent;
    aged_bytes[flow]   = aged;
    request_status(flow);
  endtask

  `include "tb_ecs_tests.svh"

endmodule

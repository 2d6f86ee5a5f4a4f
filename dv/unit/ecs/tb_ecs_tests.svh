// Credit scheduler test cases

  // Two walker sweeps plus the write-off time
  localparam int WRITEOFF_WAIT = 3 * NUM_FLOWS;

  // Expected share of each saturated flow under strict and weighted children
  function automatic real expected_share(int flow, int active[$]);
    int  lane;
    int  tclass;
    bit  lane_busy[NUM_LANES];
    bit  class_busy[NUM_CLASSES];
    int  sources;
    real port_share;
    real class_share;
    real weight_sum;
    int  strict_lane;
    int  strict_class;
    lane   = flow / (NUM_CLASSES * NUM_ADAPTERS);
    tclass = (flow / NUM_ADAPTERS) % NUM_CLASSES;
    foreach (lane_busy[index]) lane_busy[index] = 1'b0;
    foreach (class_busy[index]) class_busy[index] = 1'b0;
    sources = 0;
    foreach (active[index]) begin
      int other_lane;
      int other_class;
      other_lane  = active[index] / (NUM_CLASSES * NUM_ADAPTERS);
      other_class = (active[index] / NUM_ADAPTERS) % NUM_CLASSES;
      lane_busy[other_lane] = 1'b1;
      if (other_lane == lane) class_busy[other_class] = 1'b1;
      if (other_lane == lane && other_class == tclass) sources++;
    end

    // Port level
    strict_lane = -1;
    for (int index = 0; index < NUM_LANES; index++) begin
      if (lane_busy[index] && cfg.ecs_port_strict[index]) strict_lane = index;
    end
    if (strict_lane >= 0) begin
      port_share = (strict_lane == lane) ? 1.0 : 0.0;
    end else begin
      weight_sum = 0.0;
      for (int index = 0; index < NUM_LANES; index++) begin
        if (lane_busy[index]) weight_sum += real'(cfg.ecs_port_quantum[12*index+:12]);
      end
      port_share = real'(cfg.ecs_port_quantum[12*lane+:12]) / weight_sum;
    end

    // Class level
    strict_class = -1;
    for (int index = 0; index < NUM_CLASSES; index++) begin
      if (class_busy[index] && cfg.ecs_class_strict[index]) strict_class = index;
    end
    if (strict_class >= 0) begin
      class_share = (strict_class == tclass) ? 1.0 : 0.0;
    end else begin
      weight_sum = 0.0;
      for (int index = 0; index < NUM_CLASSES; index++) begin
        if (class_busy[index]) weight_sum += real'(cfg.ecs_class_quantum[12*index+:12]);
      end
      class_share = real'(cfg.ecs_class_quantum[12*tclass+:12]) / weight_sum;
    end

    // Source level shares equally
    return port_share * class_share / real'(sources);
  endfunction

  // Saturate a set of flows and compare grant counts with the expected shares
  task automatic run_shares(string name, int active[$]);
    longint start_grants[NUM_FLOWS];
    longint window_total;
    int     worst;
    real    worst_error;
    int     bad;
    foreach (active[index]) begin
      send_status(active[index], 64'd4_000_000, 1, 0, 0);
    end
    repeat (4000) @(posedge clk);
    foreach (active[index]) start_grants[active[index]] = grants[active[index]];
    window_total = total_grants;
    repeat (40000) @(posedge clk);
    window_total = total_grants - window_total;
    bad         = 0;
    worst       = 0;
    worst_error = 0.0;
    foreach (active[index]) begin
      int  flow;
      real expected;
      real got;
      real allowed;
      flow     = active[index];
      expected = expected_share(flow, active) * real'(window_total);
      got      = real'(grants[flow] - start_grants[flow]);
      allowed  = 0.04 * expected + 12.0;
      if ((got - expected > allowed) || (expected - got > allowed)) begin
        if (bad < 6) $display("  flow %0d: %0.0f grants, expected %0.1f", flow, got, expected);
        bad++;
      end
      if ((got - expected) * (got - expected) > worst_error * worst_error) begin
        worst_error = (got > expected) ? got - expected : expected - got;
        worst = flow;
      end
    end
    $display("  %s: %0d grants over %0d flows, largest deviation %0.1f grants (flow %0d)", name,
             window_total, active.size(), worst_error, worst);
    check(window_total > 1000, $sformatf("%s: only %0d grants in the window", name, window_total));
    check(bad == 0, $sformatf("%s: %0d flows outside their share", name, bad));
  endtask

  // Grant rate with every output queue active
  task automatic test_grant_rate(int lanes, int classes);
    int     active[$];
    longint start;
    real    rate;
    $display("test grant rate over %0d output queues", lanes * classes);
    default_config();
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();

    // Lift the port shapers so that only the pick rate is measured
    cfg.ecs_overspeed = 8'd255;
    for (int lane = 0; lane < lanes; lane++) begin
      for (int tclass = 0; tclass < classes; tclass++) begin
        for (int source = 0; source < 2; source++) active.push_back(flow_of(lane, tclass, 2 * lane + source));
      end
    end
    foreach (active[index]) send_status(active[index], 64'd4_000_000, 1, 0, 0);
    repeat (2000) @(posedge clk);
    start = total_grants;
    repeat (10000) @(posedge clk);
    rate = real'(total_grants - start) / 10000.0;
    $display("  %0.3f grants per cycle", rate);
    // One list gets an attempt every four cycles
    check(rate > ((lanes * classes >= 8) ? 0.8 : 0.2), $sformatf("grant rate %0.3f per cycle", rate));
  endtask

  // One flow from first status to close
  task automatic test_single_flow();
    int flow;
    $display("test single flow");
    default_config();
    sources_send = 1'b0;
    aging_time   = 300;
    restart();
    flow = flow_of(2, 3, 17);
    append_packet(flow, 1500);
    settle(40, 5000);
    check(grants[flow] == 3, $sformatf("single flow: %0d grants for 1500 bytes", grants[flow]));
    check(granted_bytes[flow] == 1536, $sformatf("single flow: granted %0d", granted_bytes[flow]));
    check(echo_cells[flow] == 12, $sformatf("single flow: echo %0d cells", echo_cells[flow]));
    check(dut.u_reserve.reserved_total == 16'd12,
          $sformatf("single flow: reservation %0d, expected 12", dut.u_reserve.reserved_total));
    sources_send = 1'b1;
    settle(600, 20000);
    check(aged_bytes[flow] == 36, $sformatf("single flow: aged %0d", aged_bytes[flow]));
    check_drained("single flow");
    check_released("single flow");
  endtask

  // One flow of one-cell packets keeps one cell per cycle arriving while its statuses and
  // grants share the flow's bank with the arrivals
  task automatic test_single_flow_rate(cell_size_e cell_size, credit_size_e credit_size);
    int     flow;
    longint start_bytes;
    longint start_cycle;
    real    rate;
    $display("test single flow of 64-byte packets at one cell per cycle, %0d-byte cells, %0d-byte credit",
             cell_size_bytes(cell_size), 512 << credit_size);
    default_config();
    cfg.cell_size   = cell_size;
    cfg.credit_size = credit_size;
    aging_time      = 0;
    flight_skew     = 0;
    restart();
    flow = flow_of(0, 0, 3);

    // Keep 64 packets queued at the source
    fork
      begin
        repeat (24000) begin
          while (packets[flow].size() < 64) append_packet(flow, 64);
          @(posedge clk);
        end
      end
      begin
        repeat (4000) @(posedge clk);
        start_bytes = arrived_bytes[flow];
        start_cycle = cycle;
        repeat (16000) @(posedge clk);
        rate = real'(arrived_bytes[flow] - start_bytes) / 64.0 / real'(cycle - start_cycle);
      end
    join
    $display("  %0.3f cells per cycle", rate);
    check(rate >= 0.99, $sformatf("single flow: %0.3f cells per cycle", rate));
    settle(600, 40000);
    check_drained("single flow rate");
    check_released("single flow rate");
  endtask

  // Duplicate, stale, reordered and foreign messages
  task automatic test_stale_status();
    int            flow;
    longint        earlier;
    longint        stale_before;
    peer_message_t message;
    $display("test duplicate, stale and reordered flow status");
    default_config();
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    flow = flow_of(0, 1, 99);
    send_status(flow, 1000, 8, 0, 0);
    settle(40, 5000);
    check(granted_bytes[flow] == 1024, $sformatf("stale: granted %0d for 1000 bytes", granted_bytes[flow]));

    // Repeat the same totals
    earlier       = answers[flow];
    stale_before = stale_seen;
    raw_queue.push_back(status_message(flow));
    settle(40, 5000);
    check(stale_seen == stale_before + 1, "stale: a repeated status was not counted as stale");
    check(answers[flow] == earlier + 1, "stale: a repeated status with unused credit was not answered");
    check(granted_bytes[flow] == 1024, "stale: a repeated status changed the grant total");

    // Newer totals, then an older message behind them
    queued_bytes[flow] = 2000;
    queued_cells[flow] = 16;
    message = status_message(flow);
    queued_bytes[flow] = 3000;
    queued_cells[flow] = 24;
    stale_before = stale_seen;
    raw_queue.push_back(status_message(flow));
    raw_queue.push_back(message);
    settle(40, 5000);
    check(stale_seen == stale_before + 1, "stale: an older status was not counted as stale");
    check(granted_bytes[flow] == 3072, $sformatf("stale: granted %0d for 3000 bytes", granted_bytes[flow]));

    // A total from more than half the range behind is stale as well
    message = status_message(flow);
    message.message.total0 = wire_total(3000 + TOTAL_RANGE / 2 + 5);
    stale_before = stale_seen;
    earlier = grants[flow];
    raw_queue.push_back(message);
    settle(40, 5000);
    check(grants[flow] == earlier, "stale: a total half a range away caused a grant");

    // Messages of other types are dropped without effect
    message = status_message(flow);
    message.message.msg_type = MSG_GRANT;
    message.message.total0 = wire_total(9000);
    earlier = grants[flow];
    raw_queue.push_back(message);
    settle(40, 5000);
    check(grants[flow] == earlier, "stale: a message of another type caused a grant");
    check(status_in.ready, "stale: status input stuck after a foreign message");
  endtask

  // Aged credit is granted again
  task automatic test_aged_credit();
    int flow;
    $display("test aged credit granted again");
    default_config();
    aging_time   = 200;
    refresh_time = 0;
    restart();
    flow = flow_of(4, 0, 3);
    append_packet(flow, 256);
    settle(300, 10000);
    check(granted_bytes[flow] == 512, $sformatf("aged: first grant total %0d", granted_bytes[flow]));
    check(aged_bytes[flow] == 256, $sformatf("aged: aged %0d bytes", aged_bytes[flow]));
    check_released("aged after first packet");
    append_packet(flow, 256);
    settle(300, 10000);
    check(grants[flow] == 2, $sformatf("aged: %0d grants, the second packet needs one more", grants[flow]));
    check(arrived_bytes[flow] == 512, $sformatf("aged: %0d bytes arrived", arrived_bytes[flow]));
    check_drained("aged credit");
    check_released("aged credit");
  endtask

  // Shares at every level of the hierarchy
  task automatic test_shares();
    int active[$];
    $display("test strict and weighted shares");
    default_config();
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    busy_period  = 8;
    grant_ready_percent = 90;

    // Strict class over weighted classes
    restart();
    cfg.ecs_class_strict = 8'b0010_0000;
    active.delete();
    active.push_back(flow_of(3, 5, 1));
    active.push_back(flow_of(3, 5, 2));
    active.push_back(flow_of(3, 1, 3));
    active.push_back(flow_of(3, 2, 4));
    run_shares("strict class", active);

    // Sources in one list
    restart();
    active.delete();
    for (int source = 0; source < 6; source++) active.push_back(flow_of(1, 2, 10 + 7 * source));
    run_shares("sources", active);

    // Weighted classes in one port
    restart();
    active.delete();
    for (int tclass = 0; tclass < 4; tclass++) begin
      cfg.ecs_class_quantum[12*tclass+:12] = 12'(random_range(256, 4095));
      for (int source = 0; source < 2; source++) active.push_back(flow_of(0, tclass, 2 * tclass + source));
    end
    run_shares("weighted classes", active);

    // Weighted ports
    restart();
    active.delete();
    for (int lane = 0; lane < NUM_LANES; lane += 2) begin
      cfg.ecs_port_quantum[12*lane+:12] = 12'(random_range(256, 4095));
      active.push_back(flow_of(lane, lane / 2, 40 + lane));
      if (lane != 2) active.push_back(flow_of(lane, 7, 41 + lane));
    end
    run_shares("weighted ports", active);

    // Strict port over weighted ports, with weighted classes inside
    restart();
    cfg.ecs_port_strict = 8'b1000_0000;
    cfg.ecs_class_quantum[12*0+:12] = 12'd512;
    cfg.ecs_class_quantum[12*3+:12] = 12'd2048;
    active.delete();
    active.push_back(flow_of(7, 0, 11));
    active.push_back(flow_of(7, 3, 12));
    active.push_back(flow_of(7, 3, 13));
    active.push_back(flow_of(2, 0, 14));
    active.push_back(flow_of(5, 1, 15));
    run_shares("strict port", active);

    // Strict classes on weighted ports
    restart();
    cfg.ecs_class_strict = 8'b0000_1000;
    cfg.ecs_port_quantum[12*1+:12] = 12'd3000;
    cfg.ecs_port_quantum[12*6+:12] = 12'd1000;
    active.delete();
    active.push_back(flow_of(1, 3, 20));
    active.push_back(flow_of(1, 4, 21));
    active.push_back(flow_of(6, 4, 22));
    active.push_back(flow_of(6, 6, 23));
    active.push_back(flow_of(6, 6, 24));
    run_shares("strict classes on weighted ports", active);
  endtask

  // Port rate in bytes per cycle from its share of the 1,024-bit host bus, the overspeed and
  // the rate field
  function automatic real port_rate_bytes(int lane);
    real lane_bytes;
    int  field;
    int  lanes;
    lane_bytes = 1024.0 / 8.0 / 8.0;
    field = int'(cfg.ecs_port_rate[12*lane+:12]);
    if (field != 0) return lane_bytes * real'(field) / 256.0;
    if (!cfg.breakout[0]) lanes = 8;
    else if (!cfg.breakout[1+lane/4]) lanes = 4;
    else if (!cfg.breakout[3+lane/2]) lanes = 2;
    else lanes = 1;
    return lane_bytes * real'(lanes) * real'(cfg.ecs_overspeed) / 16.0;
  endfunction

  // Saturated ports receive grants at their shaped rate
  task automatic test_port_shaping(string name, logic [6:0] breakout, int overspeed, int rated_lane, int rate,
                                   int ports[$]);
    longint start_bytes[NUM_LANES];
    longint window;
    int     bad;
    $display("test port shaping, %s", name);
    default_config();
    cfg.credit_size = CREDIT_1024;
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    cfg.breakout      = breakout;
    cfg.ecs_overspeed = 8'(overspeed);
    if (rated_lane >= 0) cfg.ecs_port_rate[12*rated_lane+:12] = 12'(rate);
    foreach (ports[index]) begin
      for (int source = 0; source < 3; source++) begin
        send_status(flow_of(ports[index], source % 2, 7 * index + source), 64'd4_000_000, 1, 0, 0);
      end
    end
    repeat (3000) @(posedge clk);
    window = 40000;
    foreach (ports[index]) begin
      start_bytes[ports[index]] = 0;
      for (int tclass = 0; tclass < 2; tclass++) begin
        for (int source = 0; source < NUM_ADAPTERS; source++) begin
          start_bytes[ports[index]] += granted_bytes[flow_of(ports[index], tclass, source)];
        end
      end
    end
    repeat (window) @(posedge clk);
    bad = 0;
    foreach (ports[index]) begin
      longint bytes;
      real    expected;
      bytes = -start_bytes[ports[index]];
      for (int tclass = 0; tclass < 2; tclass++) begin
        for (int source = 0; source < NUM_ADAPTERS; source++) begin
          bytes += granted_bytes[flow_of(ports[index], tclass, source)];
        end
      end
      expected = port_rate_bytes(ports[index]) * real'(window);
      $display("  port at lane %0d: %0d bytes granted, %0.0f expected", ports[index], bytes, expected);
      if (real'(bytes) > expected * 1.005 + 2.0 * credit_of() || real'(bytes) < expected * 0.995 - 2.0 * credit_of()) begin
        bad++;
      end
    end
    check(bad == 0, $sformatf("port shaping, %s: %0d ports off their rate", name, bad));
  endtask

  // A credit size lowered after the buckets filled takes the buckets down to the new depth
  task automatic test_shaper_credit_change();
    int     ports[$];
    int     rates[$];
    longint start_bytes[NUM_LANES];
    longint window;
    int     bad;
    $display("test port shaping after the credit size is lowered");
    default_config();
    cfg.credit_size = CREDIT_1024;
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    ports = '{0, 2};
    rates = '{120, 220};
    cfg.breakout = 7'h07;
    foreach (ports[index]) cfg.ecs_port_rate[12*ports[index]+:12] = 12'(rates[index]);

    // Fill the buckets at 1,024-byte credits, then lower the credit size before traffic
    restart();
    cfg.credit_size = CREDIT_512;
    repeat (20) @(posedge clk);
    foreach (ports[index]) begin
      start_bytes[ports[index]] = 0;
      for (int tclass = 0; tclass < 2; tclass++) begin
        for (int source = 0; source < NUM_ADAPTERS; source++) begin
          start_bytes[ports[index]] += granted_bytes[flow_of(ports[index], tclass, source)];
        end
      end
      for (int source = 0; source < 3; source++) begin
        send_status(flow_of(ports[index], source % 2, 7 * index + source), 64'd4_000_000, 1, 0, 0);
      end
    end
    window = 3000;
    repeat (window) @(posedge clk);

    // Hold each port to the shaping bound of the interface specification, its rate plus 40 credits
    bad = 0;
    foreach (ports[index]) begin
      longint bytes;
      real    bound;
      bytes = -start_bytes[ports[index]];
      for (int tclass = 0; tclass < 2; tclass++) begin
        for (int source = 0; source < NUM_ADAPTERS; source++) begin
          bytes += granted_bytes[flow_of(ports[index], tclass, source)];
        end
      end
      bound = port_rate_bytes(ports[index]) * real'(window) + 40.0 * real'(credit_of());
      $display("  port at lane %0d: %0d bytes granted in the first %0d cycles, at most %0.0f allowed",
               ports[index], bytes, window, bound);
      if (real'(bytes) > bound) bad++;
    end
    check(bad == 0, $sformatf("port shaping after a credit change: %0d ports above their burst", bad));
  endtask

  // Sum of the reservations of some flows, read from the table
  function automatic longint reserved_sum(int flows[$]);
    longint sum;
    sum = 0;
    foreach (flows[index]) sum += peek_flow(flows[index]).credit.reservation;
    return sum;
  endfunction

  // A peer restart clears the peer's flows and reservations and holds its grants
  task automatic test_peer_reset();
    int     peer;
    int     other;
    int     peer_flows[$];
    int     other_flows[$];
    longint peer_grants;
    longint waited;
    int     cleared;
    $display("test peer restart");
    default_config();
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    peer  = 9;
    other = 12;
    for (int lane = 0; lane < NUM_LANES; lane += 3) begin
      for (int tclass = 0; tclass < NUM_CLASSES; tclass += 2) begin
        peer_flows.push_back(flow_of(lane, tclass, peer));
        other_flows.push_back(flow_of(lane, tclass, other));
      end
    end
    foreach (peer_flows[index]) send_status(peer_flows[index], 3 * credit_of(), 12, 0, 0);
    foreach (other_flows[index]) send_status(other_flows[index], 3 * credit_of(), 12, 0, 0);
    repeat (3000) @(posedge clk);
    check(reserved_sum(peer_flows) != 0, "peer restart: the peer holds no reservation before the restart");

    // Close the peer, then request its reset
    peer_reset.open[peer] = 1'b0;
    repeat (20) @(posedge clk);
    peer_grants = 0;
    foreach (peer_flows[index]) peer_grants += grants[peer_flows[index]];
    foreach (peer_flows[index]) send_status(peer_flows[index], 6 * credit_of(), 24, 0, 0);
    while (status_queue.size() != 0 || status_in.valid) @(posedge clk);
    repeat (300) @(posedge clk);
    begin
      longint closed_grants;
      closed_grants = 0;
      foreach (peer_flows[index]) closed_grants += grants[peer_flows[index]];
      check(closed_grants == peer_grants, $sformatf("peer restart: %0d grants to a closed peer",
                                                    closed_grants - peer_grants));
    end
    peer_reset.adapter = ADAPTER_W'(peer);
    peer_reset.request = 1'b1;
    waited = 0;
    while (!peer_reset.done && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    peer_reset.request = 1'b0;
    check(waited < 2000, "peer restart: done not pulsed within 2000 cycles");
    $display("  done after %0d cycles", waited);
    repeat (200) @(posedge clk);
    check(peer_reset.done == 1'b0, "peer restart: done held high");
    cleared = 0;
    foreach (peer_flows[index]) begin
      bvx_ecs_pkg::flow_entry_t entry;
      entry = peek_flow(peer_flows[index]);
      if (entry.credit.open || entry.credit.reservation != 0 || entry.credit.granted_bytes != 0
          || entry.report.queued_bytes != 0) begin
        if (cleared < 4) show_flow(peer_flows[index]);
        cleared++;
      end
    end
    check(cleared == 0, $sformatf("peer restart: %0d flows of the peer not cleared", cleared));
    check(longint'(dut.u_reserve.reserved_total) == reserved_sum(other_flows),
          $sformatf("peer restart: %0d slots reserved, the other peer holds %0d", dut.u_reserve.reserved_total,
                    reserved_sum(other_flows)));
    begin
      longint after;
      after = 0;
      foreach (peer_flows[index]) after += grants[peer_flows[index]];
      check(after == peer_grants, $sformatf("peer restart: %0d grants while the peer was closed",
                                            after - peer_grants));
    end

    // The peer opens again with totals from zero and is served
    foreach (peer_flows[index]) begin
      int flow;
      flow = peer_flows[index];
      queued_bytes[flow]  = 0;
      queued_cells[flow]  = 0;
      granted_bytes[flow] = 0;
      echo_cells[flow]    = 0;
    end
    peer_reset.open[peer] = 1'b1;
    foreach (peer_flows[index]) send_status(peer_flows[index], 2 * credit_of(), 8, 0, 0);
    repeat (3000) @(posedge clk);
    begin
      int unserved;
      unserved = 0;
      foreach (peer_flows[index]) if (granted_bytes[peer_flows[index]] != 2 * credit_of()) unserved++;
      check(unserved == 0, $sformatf("peer restart: %0d flows of the peer not granted again", unserved));
    end
  endtask

  // Append one 256-byte packet per flow and period, spread evenly over the period
  task automatic sparse_traffic(int flows[$], int period, int cycles, output longint offered);
    offered = 0;
    for (int step = 0; step < cycles; step++) begin
      foreach (flows[index]) begin
        if ((step + index * period / flows.size()) % period == 0) begin
          append_packet(flows[index], 256);
          offered += 256;
        end
      end
      @(posedge clk);
    end
  endtask

  function automatic longint arrived_sum(int flows[$]);
    longint sum;
    sum = 0;
    foreach (flows[index]) sum += arrived_bytes[flows[index]];
    return sum;
  endfunction

  // Sparse flows use half of each credit, and the port still carries its full rate
  task automatic test_sparse_shaping();
    int     flows[$];
    longint start;
    longint offered;
    longint carried;
    real    rate;
    int     window;
    $display("test port shaping with sparse flows");
    default_config();
    aging_time   = 300;
    refresh_time = 2000;
    restart();
    cfg.breakout = 7'h07;
    cfg.ecs_port_rate[11:0] = 12'd256;
    rate   = port_rate_bytes(0);
    window = 30000;
    for (int source = 0; source < 64; source++) flows.push_back(flow_of(0, 0, source));

    // Below the rate every packet passes
    sparse_traffic(flows, 1170, 4000, offered);
    start = arrived_sum(flows);
    sparse_traffic(flows, 1170, window, offered);
    carried = arrived_sum(flows) - start;
    $display("  below the rate: %0d bytes offered, %0d carried, port rate %0.1f bytes per cycle", offered,
             carried, rate);
    check(real'(carried) >= 0.95 * real'(offered),
          $sformatf("sparse shaping: %0d of %0d offered bytes carried below the rate", carried, offered));

    // Above the rate the port is held to it
    sparse_traffic(flows, 512, 4000, offered);
    start = arrived_sum(flows);
    sparse_traffic(flows, 512, window, offered);
    carried = arrived_sum(flows) - start;
    $display("  above the rate: %0d bytes offered, %0d carried, %0.0f expected", offered, carried,
             rate * real'(window));
    check(real'(carried) <= rate * real'(window) * 1.01 + real'(34 * credit_of()),
          $sformatf("sparse shaping: %0d bytes carried above the rate", carried));
    check(real'(carried) >= rate * real'(window) * 0.97,
          $sformatf("sparse shaping: only %0d bytes carried above the rate", carried));
    settle(600, 600000);
    check_drained("sparse shaping");
    check_released("sparse shaping");
  endtask

  // Grants stay under one admitted cell per cycle whatever the packet size
  task automatic test_cell_shaper(string name, int packet_bytes, cell_size_e cell_size, credit_size_e credit_size);
    int     active[$];
    longint start;
    real    cells_per_cycle;
    $display("test cell shaper, %s", name);
    default_config();
    cfg.cell_size   = cell_size;
    cfg.credit_size = credit_size;
    aging_time   = 0;
    refresh_time = 0;
    // Keep every flow open between its grants, so that no flow waits to open and the flow
    // quota refuses none
    flight_base  = 400;
    restart();
    cfg.ecs_overspeed = 8'd255;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int source = 0; source < 2; source++) active.push_back(flow_of(lane, source, 3 * lane + source));
    end
    foreach (active[index]) begin
      for (int packet = 0; packet < 1000 * cell_size_bytes(cell_size) / packet_bytes; packet++) begin
        append_packet(active[index], packet_bytes);
      end
    end
    repeat (3000) @(posedge clk);
    start = total_grants;
    repeat (10000) @(posedge clk);

    // The estimate rounds bytes per cell down to a step at most 25% below the true value
    cells_per_cycle = real'(total_grants - start) * real'(credit_of()) * real'(cells_of(packet_bytes))
                    / real'(packet_bytes) / 10000.0;
    $display("  %0d grants, %0.3f cells per cycle", total_grants - start, cells_per_cycle);
    // Allow the shaper's burst of 128 cells and one grant in flight at either end of the window
    check(cells_per_cycle <= 1.0 + real'(128 + credit_of() / 64) / 10000.0,
          $sformatf("cell shaper, %s: %0.3f cells per cycle", name, cells_per_cycle));
    check(cells_per_cycle >= 0.8, $sformatf("cell shaper, %s: only %0.3f cells per cycle", name,
                                            cells_per_cycle));
    if (cells_per_cycle < 0.8) show_lists();
    sources_send = 1'b1;
    aging_time   = 300;
    settle(600, 400000);
    check_drained(name);
    check_released(name);
  endtask

  // Per-source weights share a list, and a strict source takes it while it has need
  task automatic test_source_table();
    int     weighted[$];
    int     weights[$];
    int     strict_flow;
    longint start_grants[NUM_FLOWS];
    longint window_total;
    longint weight_sum;
    int     bad;
    $display("test per-source weights and strict sources");
    default_config();
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    busy_period  = 4;
    restart();
    weights = '{512, 1024, 2048, 3072, 0};
    weight_sum = 0;
    foreach (weights[index]) begin
      int source;
      source = 20 + 9 * index;
      weighted.push_back(flow_of(5, 3, source));
      cfg.ecs_source_weight[12*source+:12] = 12'(weights[index]);
      weight_sum += (weights[index] == 0) ? int'(cfg.ecs_source_quantum) : weights[index];
    end
    foreach (weighted[index]) send_status(weighted[index], 64'd4_000_000, 1, 0, 0);
    repeat (3000) @(posedge clk);
    foreach (weighted[index]) start_grants[weighted[index]] = grants[weighted[index]];
    window_total = total_grants;
    repeat (30000) @(posedge clk);
    window_total = total_grants - window_total;
    bad = 0;
    foreach (weighted[index]) begin
      real expected;
      real got;
      int  weight;
      weight   = (weights[index] == 0) ? int'(cfg.ecs_source_quantum) : weights[index];
      expected = real'(window_total) * real'(weight) / real'(weight_sum);
      got      = real'(grants[weighted[index]] - start_grants[weighted[index]]);
      $display("  source weight %0d: %0.0f grants, expected %0.1f", weight, got, expected);
      if (got > expected * 1.04 + 8.0 || got < expected * 0.96 - 8.0) bad++;
    end
    check(window_total > 1000, $sformatf("source table: only %0d grants in the window", window_total));
    check(bad == 0, $sformatf("source table: %0d weighted sources outside their share", bad));

    // A strict source in the same list takes every grant while it has need
    strict_flow = flow_of(5, 3, 90);
    cfg.ecs_source_strict[90] = 1'b1;
    send_status(strict_flow, 40 * credit_of(), 1, 0, 0);
    while (grants[strict_flow] == 0 && cycle - test_start < 200000) @(posedge clk);
    foreach (weighted[index]) start_grants[weighted[index]] = grants[weighted[index]];
    while (grants[strict_flow] < 40 && cycle - test_start < 200000) @(posedge clk);
    window_total = 0;
    foreach (weighted[index]) window_total += grants[weighted[index]] - start_grants[weighted[index]];
    $display("  strict source took 40 grants while the weighted sources took %0d", window_total);
    check(grants[strict_flow] == 40, $sformatf("source table: strict source got %0d of 40 grants", grants[strict_flow]));
    check(window_total <= 2, $sformatf("source table: %0d weighted grants beside a strict source", window_total));
  endtask

  // A strict source put at the head of its list in the cycle the list is picked takes that
  // attempt. Saturated flows of class 0 make the class 3 lists wait for their turn, and the
  // one-credit packets of class 3 make most attempts the last of their flow.
  task automatic test_strict_front_pick();
    int strict_flow;
    int served;
    int trials;
    $display("test strict sources put at the head in the cycle of a pick");
    default_config();
    aging_time   = 0;
    refresh_time = 0;
    restart();

    // Lift the port shapers, saturate class 0 and make one source strict
    cfg.ecs_overspeed = 8'd255;
    for (int lane = 0; lane < NUM_LANES; lane++) send_status(flow_of(lane, 0, 100 + lane), 64'd4_000_000, 1, 0, 0);
    strict_flow = flow_of(5, 3, 90);
    cfg.ecs_source_strict[90] = 1'b1;
    repeat (1000) @(posedge clk);

    // Send a packet of every weighted source, with the strict packet among them
    trials = 256;
    served = 0;
    for (int trial = 0; trial < trials; trial++) begin
      longint start;
      repeat (trial % 7) @(posedge clk);
      for (int source = 0; source < 6; source++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          append_packet(flow_of(lane, 3, 10 * lane + source), 256);
          if (source == 2 && lane == 5) append_packet(strict_flow, 552);
        end
      end
      start = cycle;
      while (!all_delivered() && cycle - start < 5000) @(posedge clk);
      if (all_delivered()) served++;
    end
    $display("  %0d of %0d rounds delivered, %0d strict appends in the cycle of a pick", served, trials,
             front_picks);
    check(front_picks != 0, "strict front pick: no strict append met a pick of its list");
    check(served == trials, $sformatf("strict front pick: %0d of %0d rounds delivered", served, trials));
    check(granted_bytes[strict_flow] >= queued_bytes[strict_flow]
          && granted_bytes[strict_flow] - credit_of() < queued_bytes[strict_flow],
          $sformatf("strict front pick: granted %0d for queued %0d", granted_bytes[strict_flow],
                    queued_bytes[strict_flow]));
  endtask

  // Links in xoff slow or stop the grants at their programmed counts
  task automatic test_link_throttle();
    longint start;
    longint slow_grants;
    longint stopped_grants;
    $display("test throttling on link receive buffers");
    default_config();
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    cfg.ecs_overspeed = 8'd255;
    for (int source = 0; source < 8; source++) begin
      send_status(flow_of(source, 0, source), 64'd4_000_000, 1, 0, 0);
    end
    repeat (2000) @(posedge clk);

    // One link busy with slow at one link and stop at two
    cfg.ecs_link_slow = 5'd1;
    cfg.ecs_link_stop = 5'd2;
    busy_period = 1_000_000;
    repeat (100) @(posedge clk);
    start = total_grants;
    repeat (8000) @(posedge clk);
    slow_grants = total_grants - start;

    // The same link stops every grant at a stop level of one
    cfg.ecs_link_stop = 5'd1;
    repeat (100) @(posedge clk);
    start = total_grants;
    repeat (8000) @(posedge clk);
    stopped_grants = total_grants - start;
    busy_period = 0;
    $display("  %0d grants while slowed, %0d while stopped", slow_grants, stopped_grants);
    check(slow_grants >= 1900 && slow_grants <= 2010,
          $sformatf("link throttle: %0d grants in 8000 slowed cycles, one every four expected", slow_grants));
    check(stopped_grants == 0, $sformatf("link throttle: %0d grants while stopped", stopped_grants));
  endtask

  // Occupancy plus reservation above the slow threshold paces the attempts, and above the
  // stop threshold holds them
  task automatic test_buffer_throttle();
    longint start;
    longint free_grants;
    longint slow_grants;
    longint stopped_grants;
    $display("test throttling on occupancy plus reservation");
    default_config();
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    cfg.ecs_overspeed = 8'd255;
    for (int source = 0; source < 8; source++) begin
      for (int tclass = 0; tclass < 8; tclass++) send_status(flow_of(source, tclass, source), 64'd4_000_000, 1, 0, 0);
    end
    repeat (2000) @(posedge clk);
    start = total_grants;
    repeat (4000) @(posedge clk);
    free_grants = total_grants - start;

    // The reservation of these flows is one slot each, so a threshold of one is exceeded
    cfg.ecs_slow_threshold = ECOUNT_W'(1);
    repeat (100) @(posedge clk);
    start = total_grants;
    repeat (8000) @(posedge clk);
    slow_grants = total_grants - start;
    cfg.ecs_stop_threshold = ECOUNT_W'(1);
    repeat (100) @(posedge clk);
    start = total_grants;
    repeat (8000) @(posedge clk);
    stopped_grants = total_grants - start;
    $display("  %0d grants in 4000 free cycles, %0d in 8000 slowed, %0d in 8000 stopped", free_grants, slow_grants,
             stopped_grants);
    check(free_grants > 3000, $sformatf("buffer throttle: only %0d grants in 4000 free cycles", free_grants));
    check(slow_grants >= 1900 && slow_grants <= 2010,
          $sformatf("buffer throttle: %0d grants in 8000 slowed cycles, one every four expected", slow_grants));
    check(stopped_grants == 0, $sformatf("buffer throttle: %0d grants while stopped", stopped_grants));
  endtask

  // An open flow at its quota gives way to a waiting flow
  task automatic test_quota();
    int     flows[2];
    int     leader;
    longint leader_grants;
    $display("test flow quota and opening rotation");
    default_config();
    aging_time   = 300;
    refresh_time = 1000;
    restart();
    cfg.ecs_stop_threshold  = '0;
    cfg.ecs_slow_threshold  = '0;
    cfg.ecs_queue_threshold = ECOUNT_W'(8191);
    cfg.ecs_flow_quota      = 16'd2048;
    flows[0] = flow_of(0, 0, 1);
    flows[1] = flow_of(0, 0, 2);
    foreach (flows[index]) begin
      for (int packet = 0; packet < 4; packet++) append_packet(flows[index], 9216);
    end
    settle(100, 10000);
    check(total_grants == 0, "quota: grants above the stop threshold");
    cfg.ecs_stop_threshold = ECOUNT_W'(150);
    cfg.ecs_slow_threshold = ECOUNT_W'(150);
    while (total_grants == 0 && cycle - test_start < 100000) @(posedge clk);
    leader = (grants[flows[0]] != 0) ? 0 : 1;
    while (grants[flows[1-leader]] == 0 && cycle - test_start < 100000) @(posedge clk);
    leader_grants = grants[flows[leader]];
    $display("  first flow took %0d grants before the second opened", leader_grants);
    check(leader_grants >= 1 && leader_grants <= 4,
          $sformatf("quota: first flow took %0d grants while the second waited", leader_grants));
    settle(600, 400000);
    check_drained("quota");
    check_released("quota");
  endtask

  // A closed flow opens only while its reservation fits under the stop threshold
  task automatic test_opening_room();
    int flows[3];
    $display("test opening only with room under the stop threshold");
    default_config();
    sources_send = 1'b0;
    aging_time   = 300;
    refresh_time = 0;
    restart();
    cfg.ecs_stop_threshold  = ECOUNT_W'(200);
    cfg.ecs_slow_threshold  = ECOUNT_W'(200);
    cfg.ecs_queue_threshold = ECOUNT_W'(8191);
    foreach (flows[index]) begin
      flows[index] = flow_of(4, 4, 60 + index);
      append_packet(flows[index], 9216);
      repeat (30) @(posedge clk);
    end
    settle(200, 50000);
    $display("  grants %0d, %0d and %0d, %0d slots reserved", grants[flows[0]], grants[flows[1]],
             grants[flows[2]], dut.u_reserve.reserved_total);
    check(grants[flows[0]] == 18 && grants[flows[1]] == 18,
          "opening room: the first two flows were not granted their packets");
    check(grants[flows[2]] == 0, "opening room: a third flow opened beyond the stop threshold");
    check(dut.u_reserve.reserved_total == 16'd144,
          $sformatf("opening room: %0d slots reserved, expected 144", dut.u_reserve.reserved_total));
    sources_send = 1'b1;
    settle(600, 100000);
    check_drained("opening room");
    check_released("opening room");
  endtask

  // Permit slots come off the room for unicast openings while permits are enabled
  task automatic test_permit_room(string name, int pool, logic [NUM_CLASSES-1:0] lossless, cell_size_e cell_size);
    int flows[3];
    int packet_cells;
    int permit_slots;
    $display("test %s", name);
    default_config();
    sources_send = 1'b0;
    aging_time   = 300;
    refresh_time = 0;
    restart();
    packet_cells = (9216 + int'(cell_bytes(cell_size)) - 1) / int'(cell_bytes(cell_size));
    permit_slots = pool * $countones(lossless) * packet_cells;
    cfg.cell_size           = cell_size;
    cfg.lossless            = lossless;
    cfg.mc_permit_enable    = 1'b1;
    cfg.mc_permit_pool      = PERMIT_POOL_W'(pool);
    cfg.mc_permit_home      = ADAPTER_W'(9);
    cfg.ecs_stop_threshold  = ECOUNT_W'(permit_slots + 2 * packet_cells + packet_cells / 2);
    cfg.ecs_slow_threshold  = cfg.ecs_stop_threshold;
    cfg.ecs_queue_threshold = ECOUNT_W'(8191);
    $display("  %0d permit slots, stop threshold %0d", permit_slots, cfg.ecs_stop_threshold);
    repeat (10) @(posedge clk);
    foreach (flows[index]) begin
      flows[index] = flow_of(2, 3, 40 + index);
      append_packet(flows[index], 9216);
      repeat (30) @(posedge clk);
    end
    settle(200, 50000);
    $display("  with permits: grants %0d, %0d and %0d, %0d slots reserved", grants[flows[0]], grants[flows[1]],
             grants[flows[2]], dut.u_reserve.reserved_total);
    check(grants[flows[0]] == 18 && grants[flows[1]] == 18,
          $sformatf("%s: the first two flows were not granted their packets", name));
    check(grants[flows[2]] == 0, $sformatf("%s: a third flow opened inside the permit slots", name));
    check(int'(dut.u_reserve.reserved_total) == 2 * packet_cells,
          $sformatf("%s: %0d slots reserved, expected %0d", name, dut.u_reserve.reserved_total, 2 * packet_cells));
    cfg.mc_permit_enable = 1'b0;
    settle(200, 50000);
    $display("  without permits: grants %0d, %0d and %0d", grants[flows[0]], grants[flows[1]], grants[flows[2]]);
    check(grants[flows[2]] == 18, $sformatf("%s: the third flow did not open once permits were off", name));
    sources_send = 1'b1;
    settle(600, 100000);
    check_drained(name);
    check_released(name);
  endtask

  // Many sources flood one port with maximum-size packets
  task automatic test_flood(string name, int sources, int queue_threshold, int pause_cycles,
                            int stop_threshold);
    $display("test %s", name);
    default_config();
    aging_time   = 300;
    refresh_time = 1500;
    flight_base  = 100;
    flight_skew  = 400;
    drain_interval = 2;
    restart();
    cfg.ecs_queue_threshold = ECOUNT_W'(queue_threshold);
    cfg.ecs_stop_threshold  = ECOUNT_W'(stop_threshold);
    cfg.ecs_slow_threshold  = ECOUNT_W'(stop_threshold);
    drain_paused = pause_cycles != 0;
    for (int source = 0; source < sources; source++) begin
      for (int index = 0; index < 3; index++) append_packet(flow_of(0, 0, source), 9216);
    end
    repeat (pause_cycles) @(posedge clk);
    drain_paused = 1'b0;
    wait_delivered(1_000_000);
    settle(800, 1_000_000);
    $display("  peak occupancy %0d slots, %0d grants", peak_occupancy, total_grants);
    check(!occupancy_failed, $sformatf("%s: buffer bound broken", name));
    check_drained(name);
    check_released(name);
  endtask

  // A lost cell is written off so that its flow closes and later packets still flow
  task automatic test_lost_cell();
    int lossy;
    int other;
    $display("test lost cell written off");
    default_config();
    cfg.cell_size   = CELL_SIZE_256;
    cfg.credit_size = CREDIT_4096;
    aging_time      = 300;
    refresh_time    = 1000;
    restart();
    cfg.ecs_flow_quota = 16'd4096;
    lossy = flow_of(1, 6, 33);
    other = flow_of(1, 6, 34);
    lose_cell[lossy] = 4;
    for (int index = 0; index < 16; index++) append_packet(lossy, 256);
    for (int index = 0; index < 16; index++) append_packet(other, 256);
    settle(3000, 200000);
    repeat (WRITEOFF_WAIT) @(posedge clk);
    check(lost_bytes[lossy] == 256, $sformatf("lost cell: %0d bytes lost", lost_bytes[lossy]));
    check_drained("lost cell");
    check_released("lost cell");
    for (int index = 0; index < 16; index++) append_packet(lossy, 256);
    settle(3000, 200000);
    repeat (WRITEOFF_WAIT) @(posedge clk);
    check(arrived_bytes[lossy] == 31 * 256, $sformatf("lost cell: %0d bytes arrived after the loss",
                                                      arrived_bytes[lossy]));
    check_drained("after the lost cell");
    check_released("after the lost cell");
  endtask

  // A lost final flow status is recovered by a poll
  task automatic test_lost_status();
    int     flow;
    longint polls;
    $display("test lost final flow status recovered by a poll");
    default_config();
    aging_time   = 200;
    refresh_time = 0;
    restart();
    flow = flow_of(6, 2, 77);
    append_packet(flow, 1500);
    repeat (60) @(posedge clk);
    drop_status_percent = 100;
    repeat (WRITEOFF_WAIT) @(posedge clk);
    check(statuses_dropped != 0, "lost status: no flow status was dropped");
    check(answers[flow] != 0, "lost status: no poll reached the source");
    drop_status_percent = 0;
    repeat (WRITEOFF_WAIT) @(posedge clk);
    polls = answers[flow];
    repeat (WRITEOFF_WAIT) @(posedge clk);
    check(answers[flow] == polls, "lost status: polls went on after the source answered");
    check_drained("lost status");
    check_released("lost status");
  endtask

  // Reset in mid-traffic, then a flow status taken in the first cycle of the run
  task automatic test_reset_traffic();
    int flow;
    $display("test reset in mid-traffic and a transfer in the first cycle");
    default_config();
    restart();
    for (int source = 0; source < 30; source++) begin
      for (int index = 0; index < 2; index++) append_packet(flow_of(3, 1, source), 9216);
    end
    repeat (3000) @(posedge clk);
    check(total_grants != 0, "reset: no grants before the reset");
    cfg.run = 1'b0;
    rst_n   = 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    rst_n = 1'b1;
    flow = flow_of(5, 4, 8);
    append_packet(flow, 700);
    repeat (INIT_CYCLES) @(posedge clk);
    check(status_in.valid && !status_in.ready, "reset: flow status taken before the run");
    cfg.run = 1'b1;
    @(posedge clk);
    #0;
    check(status_in.ready, "reset: flow status not taken in the first cycle of the run");
    settle(1000, 50000);
    check(grants[flow] == 2, $sformatf("reset: %0d grants after the reset, expected 2", grants[flow]));
    check_drained("reset");
    check_released("reset");
  endtask

  // Reservations capped at reported cells let many flows of short packets open at once
  task automatic test_reported_cells();
    int flows[$];
    int granted;
    $display("test reservation capped at reported cells");
    default_config();
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    cfg.ecs_queue_threshold = ECOUNT_W'(8191);
    for (int lane = 0; lane < 3; lane++) begin
      for (int source = 0; source < 100; source++) flows.push_back(flow_of(lane, 2, source));
    end
    foreach (flows[index]) append_packet(flows[index], 256);
    settle(200, 50000);
    granted = 0;
    foreach (flows[index]) if (grants[flows[index]] == 1) granted++;
    $display("  %0d of %0d flows open, %0d slots reserved", granted, flows.size(), dut.u_reserve.reserved_total);
    check(granted == flows.size(), $sformatf("reported cells: %0d of %0d flows granted", granted, flows.size()));
    check(dut.u_reserve.reserved_total == 16'(2 * flows.size()),
          $sformatf("reported cells: %0d slots reserved, expected %0d", dut.u_reserve.reserved_total,
                    2 * flows.size()));
    sources_send = 1'b1;
    aging_time   = 300;
    settle(600, 50000);
    check_drained("reported cells");
    check_released("reported cells");
  endtask

  // A flow stays open, with room for its whole packet, until the packet has arrived
  task automatic test_packet_in_flight();
    int flow;
    int worst;
    $display("test reservation held while a packet is in flight");
    default_config();
    cfg.cell_size = CELL_SIZE_256;
    aging_time    = 300;
    refresh_time  = 0;
    flight_base   = 50;
    flight_skew   = 2000;
    restart();
    flow = flow_of(7, 7, 127);
    append_packet(flow, 9216);
    while (grants[flow] == 0) @(posedge clk);
    busy_period = 1_000_000;
    worst = 1000;
    while (arrived_bytes[flow] < 9216 && cycle - test_start < 200000) begin
      int margin;
      @(posedge clk);
      margin = int'(dut.u_reserve.reserved_total) + int'(arrived_bytes[flow] / 256) - 36;
      if (margin < worst) worst = margin;
    end
    $display("  %0d grants before the throttle, smallest margin %0d slots", grants[flow], worst);
    check(worst >= 0, $sformatf("in flight: reservation fell %0d slots below the cells on their way", -worst));
    busy_period = 0;
    settle(600, 50000);
    check_drained("in flight");
    check_released("in flight");
  endtask

  // Random configurations and traffic
  task automatic test_random(int round);
    int flows;
    int packets_total;
    int gap_limit;
    int pause_cycles;
    int active[$];
    int max_packet;
    $display("test random round %0d", round);
    default_config();
    cfg.cell_size   = cell_size_e'(random_below(3));
    cfg.credit_size = credit_size_e'(random_below(4));
    max_packet      = 64 * random_range(4, 144);
    cfg.max_packet  = PKT_LEN_W'(max_packet);
    cfg.ecs_port_strict  = 8'(random_word()) & 8'(random_word());
    cfg.ecs_class_strict = 8'(random_word()) & 8'(random_word());
    for (int index = 0; index < NUM_LANES; index++) cfg.ecs_port_quantum[12*index+:12] = 12'(random_range(256, 4095));
    for (int index = 0; index < NUM_CLASSES; index++) cfg.ecs_class_quantum[12*index+:12] = 12'(random_range(256, 4095));
    cfg.ecs_source_quantum = 12'(random_range(0, 4095));
    for (int source = 0; source < NUM_ADAPTERS; source++) begin
      cfg.ecs_source_weight[12*source+:12] = (random_below(2) == 0) ? 12'(random_range(0, 4095)) : '0;
      cfg.ecs_source_strict[source] = random_below(16) == 0;
    end
    cfg.ecs_flow_quota     = 16'(random_range(512, 65535));
    aging_time          = random_range(100, 800);
    refresh_time        = random_range(500, 3000);
    stale_percent       = random_range(0, 30);
    grant_ready_percent = random_range(50, 100);
    busy_period         = random_below(2) * random_range(2, 5);
    drop_status_percent = random_below(2) * random_range(1, 5);
    flight_base         = random_range(10, 200);
    flight_skew         = random_range(0, 500);
    drain_interval      = random_range(1, 4);
    restart();
    cfg.ecs_stop_threshold  = ECOUNT_W'((random_below(4) == 0) ? random_range(8000, 16383) : random_range(1500, 8000));
    cfg.ecs_slow_threshold  = ECOUNT_W'(random_range(1000, int'(cfg.ecs_stop_threshold)));
    cfg.ecs_queue_threshold = ECOUNT_W'(random_range(400, 16383));
    flows = random_range(8, 60);
    active.delete();
    for (int index = 0; index < flows; index++) begin
      active.push_back(flow_of(random_below(NUM_LANES), random_below(NUM_CLASSES), random_below(NUM_ADAPTERS)));
    end
    for (int index = 0; index < 3; index++) lose_cell[active[random_below(active.size())]] = random_below(60);
    $display("  cell %0d, credit %0d, packet limit %0d, %0d flows, stop %0d, slow %0d, queue %0d",
             cell_size_bytes(cfg.cell_size), credit_of(), max_packet, flows, cfg.ecs_stop_threshold,
             cfg.ecs_slow_threshold, cfg.ecs_queue_threshold);
    packets_total = random_range(300, 1500);
    gap_limit     = random_range(1, 40);
    pause_cycles  = random_below(2) * random_range(1000, 30000);
    drain_paused  = pause_cycles != 0;
    $display("  %0d packets, gaps below %0d cycles, drain paused for %0d cycles", packets_total, gap_limit,
             pause_cycles);
    for (int step = 0; step < packets_total; step++) begin
      int flow;
      flow = active[random_below(active.size())];
      if (random_below(4) == 0) append_packet(flow, max_packet);
      else append_packet(flow, random_range(64, max_packet));
      repeat (random_below(gap_limit)) @(posedge clk);
      if (cycle - test_start > INIT_CYCLES + pause_cycles) drain_paused = 1'b0;
    end
    while (cycle - test_start <= INIT_CYCLES + pause_cycles) @(posedge clk);
    drain_paused = 1'b0;
    wait_delivered(1_500_000);
    settle(1000, 1_500_000);
    for (int waited = 0; waited < 8 * WRITEOFF_WAIT && dut.u_reserve.reserved_total != '0; waited++) begin
      @(posedge clk);
    end
    $display("  peak occupancy %0d slots, %0d grants, %0d stale", peak_occupancy, total_grants, stale_seen);
    check(!occupancy_failed, "random: buffer bound broken");
    check_drained($sformatf("random round %0d", round));
    check_released($sformatf("random round %0d", round));
  endtask

  // Keep flows backlogged, with a deep queue reported by hand or, for a nonzero packet size,
  // with that many packets that the sources send
  task automatic backlog(int flows[$], int packet_bytes, int packet_count);
    foreach (flows[index]) begin
      if (packet_bytes == 0) begin
        send_status(flows[index], 64'd4_000_000, 1, 0, 0);
      end else begin
        for (int packet = 0; packet < packet_count; packet++) append_packet(flows[index], packet_bytes);
      end
    end
  endtask

  // Wait some cycles, and for a nonzero depth top every flow up with packets whenever its
  // reported bytes lead its grants by less than that depth
  task automatic top_up(int flows[$], int packet_bytes, int depth, int cycles);
    repeat (cycles) begin
      if (depth != 0) begin
        foreach (flows[index]) begin
          int flow;
          flow = flows[index];
          if (queued_bytes[flow] - granted_bytes[flow] < depth) begin
            for (int packet = 0; packet < depth / packet_bytes; packet++) append_packet(flow, packet_bytes);
          end
        end
      end
      @(posedge clk);
    end
  endtask

  // Saturate flows and compare their grants with the shares of their programmed quanta. A
  // nonzero depth keeps the demand of each flow shallow, so that its lists empty at times.
  task automatic run_quanta(string name, int flows[$], int weights[$], int packet_bytes, int depth,
                            int window);
    longint start_grants[NUM_FLOWS];
    longint window_total;
    longint weight_sum;
    int     bad;
    if (depth == 0) backlog(flows, packet_bytes, window + 8000);
    top_up(flows, packet_bytes, depth, 4000);
    foreach (flows[index]) start_grants[flows[index]] = grants[flows[index]];
    window_total = total_grants;
    top_up(flows, packet_bytes, depth, window);
    window_total = total_grants - window_total;
    weight_sum = 0;
    foreach (weights[index]) weight_sum += weights[index];
    bad = 0;
    foreach (flows[index]) begin
      real expected;
      real got;
      expected = real'(window_total) * real'(weights[index]) / real'(weight_sum);
      got      = real'(grants[flows[index]] - start_grants[flows[index]]);
      $display("  %s: weight %0d, %0.0f grants, expected %0.1f", name, weights[index], got, expected);
      if (got > expected * 1.04 + 8.0 || got < expected * 0.96 - 8.0) bad++;
    end
    check(window_total > 400, $sformatf("%s: only %0d grants in the window", name, window_total));
    check(bad == 0, $sformatf("%s: %0d flows outside their share", name, bad));
  endtask

  // Sources of one list with quanta q, 2q, 3q and 4q, all below one credit
  task automatic test_source_quanta();
    int flows[$];
    int weights[$];
    $display("test source quanta below one credit");
    default_config();
    cfg.ecs_flow_quota = 16'hFFFF;
    cfg.credit_size = CREDIT_4096;
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    for (int index = 0; index < 4; index++) begin
      int source;
      source = 30 + 5 * index;
      flows.push_back(flow_of(1, 2, source));
      weights.push_back(593 * (index + 1));
      cfg.ecs_source_weight[12*source+:12] = 12'(593 * (index + 1));
    end
    run_quanta("source quanta", flows, weights, 0, 0, 40000);
  endtask

  // Two ports at quanta 1:3 under the cell shaper, with one-cell packets
  task automatic test_port_quanta(credit_size_e credit_size, int low_quantum);
    int flows[$];
    int weights[$];
    $display("test port quanta %0d and %0d with one-cell packets", low_quantum, 3 * low_quantum);
    default_config();
    cfg.ecs_flow_quota = 16'hFFFF;
    cfg.credit_size = credit_size;
    aging_time   = 0;
    refresh_time = 0;
    // Keep every flow open between its grants, so that no flow waits to open and the flow
    // quota refuses none
    flight_base  = 400;
    restart();
    cfg.breakout      = 7'h01;
    cfg.ecs_overspeed = 8'd255;
    cfg.ecs_port_quantum[12*0+:12] = 12'(low_quantum);
    cfg.ecs_port_quantum[12*4+:12] = 12'(3 * low_quantum);
    for (int source = 0; source < 2; source++) begin
      flows.push_back(flow_of(0, 0, 10 + source));
      weights.push_back(1);
      flows.push_back(flow_of(4, 0, 20 + source));
      weights.push_back(3);
    end
    run_quanta("port quanta", flows, weights, 64, 0, 60000);
  endtask

  // Compare the grants of two children, each fed by its own flows, with the shares of their
  // quanta. Deficit round robin charged one credit C per grant keeps each child within C plus
  // twice its quantum of its due over a window, and the share error follows from those bounds.
  task automatic run_child_shares(string name, int child_flows[2][$], int quanta[2], int window);
    longint start_grants[2];
    longint child_grants[2];
    real    total;
    real    slack;
    for (int child = 0; child < 2; child++) backlog(child_flows[child], 64, window + 8000);
    repeat (4000) @(posedge clk);
    for (int child = 0; child < 2; child++) begin
      start_grants[child] = 0;
      for (int index = 0; index < child_flows[child].size(); index++) begin
        start_grants[child] += grants[child_flows[child][index]];
      end
    end
    repeat (window) @(posedge clk);
    total = 0.0;
    slack = 0.0;
    for (int child = 0; child < 2; child++) begin
      child_grants[child] = -start_grants[child];
      for (int index = 0; index < child_flows[child].size(); index++) begin
        child_grants[child] += grants[child_flows[child][index]];
      end
      total += real'(child_grants[child]) * real'(credit_of());
      slack += real'(credit_of()) + 2.0 * real'(quanta[child]);
    end
    check(total > 400.0 * real'(credit_of()), $sformatf("%s: only %0.0f grants in the window", name,
                                                         total / real'(credit_of())));
    for (int child = 0; child < 2; child++) begin
      real seen;
      real due;
      real error;
      seen  = real'(child_grants[child]) * real'(credit_of()) / total;
      due   = real'(quanta[child]) / real'(quanta[0] + quanta[1]);
      error = (real'(credit_of()) + 2.0 * real'(quanta[child]) + due * slack) / total;
      $display("  %s: quantum %0d, %0d grants, share %0.4f against %0.4f within %0.4f", name, quanta[child],
               child_grants[child], seen, due, error);
      check(seen <= due + error && seen >= due - error,
            $sformatf("%s: child of quantum %0d took a share of %0.4f, %0.4f due", name, quanta[child], seen,
                      due));
    end
  endtask

  // Two weighted children at quanta 1:3 whose flows reach a small flow quota and yield their
  // turns while others wait to open. The lists of the larger child are set aside often, and
  // it must still take its share once its flows are granted again.
  task automatic test_quanta_yield(bit class_level);
    int child_flows[2][$];
    int quanta[2];
    string name;
    name = class_level ? "class quanta, yielding flows" : "port quanta, yielding flows";
    $display("test %s", name);
    default_config();
    cfg.ecs_flow_quota = 16'd8192;
    cfg.credit_size    = CREDIT_4096;
    aging_time   = 0;
    refresh_time = 0;
    flight_base  = 150;
    restart();
    quanta = '{786, 2358};
    cfg.ecs_overspeed = 8'd32;
    if (class_level) begin
      cfg.ecs_class_quantum[12*0+:12] = 12'(quanta[0]);
      cfg.ecs_class_quantum[12*1+:12] = 12'(quanta[1]);
    end else begin
      cfg.breakout = 7'h01;
      cfg.ecs_port_quantum[12*0+:12] = 12'(quanta[0]);
      cfg.ecs_port_quantum[12*4+:12] = 12'(quanta[1]);
    end
    for (int source = 0; source < 2; source++) begin
      child_flows[0].push_back(flow_of(0, 0, 10 + source));
      child_flows[1].push_back(class_level ? flow_of(0, 1, 20 + source) : flow_of(4, 0, 20 + source));
    end
    run_child_shares(name, child_flows, quanta, 40000);
  endtask

  // Children with small quanta at one level, each fed by one backlogged flow toward the port at
  // lane 0, rated at 375 (23.44 bytes per cycle). A source of quantum 4,095 and a class and a
  // port of that quantum that send nothing sit beside them. The port must carry its rate, and
  // several children share it by their quanta.
  typedef enum int {
    LEVEL_SOURCE,
    LEVEL_CLASS,
    LEVEL_PORT
  } level_e;

  task automatic test_small_quanta(level_e level, int quanta[$]);
    int     flows[$];
    longint start_bytes[$];
    longint total;
    real    expected;
    int     window;
    string  name;
    case (level)
      LEVEL_SOURCE: name = "source quanta";
      LEVEL_CLASS:  name = "class quanta";
      default:      name = "port quanta";
    endcase
    foreach (quanta[index]) name = $sformatf("%s %0d", name, quanta[index]);
    $display("test %s beside idle children of quantum 4095", name);
    default_config();
    cfg.ecs_flow_quota = 16'hFFFF;
    cfg.credit_size    = CREDIT_4096;
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    cfg.breakout = 7'h07;
    cfg.ecs_port_rate[11:0] = 12'd375;
    cfg.ecs_source_weight[12*90+:12] = 12'd4095;
    cfg.ecs_class_quantum[12*7+:12] = 12'd4095;
    cfg.ecs_port_quantum[12*6+:12] = 12'd4095;
    foreach (quanta[index]) begin
      case (level)
        LEVEL_SOURCE: begin
          flows.push_back(flow_of(0, 0, 10 + index));
          cfg.ecs_source_weight[12*(10+index)+:12] = 12'(quanta[index]);
        end
        LEVEL_CLASS: begin
          flows.push_back(flow_of(0, index, 10));
          cfg.ecs_class_quantum[12*index+:12] = 12'(quanta[index]);
        end
        default: begin
          flows.push_back(flow_of(0, 0, 10));
          cfg.ecs_port_quantum[11:0] = 12'(quanta[index]);
        end
      endcase
    end
    foreach (flows[index]) send_status(flows[index], 64'd4_000_000, 1, 0, 0);
    repeat (3000) @(posedge clk);
    foreach (flows[index]) start_bytes.push_back(granted_bytes[flows[index]]);
    window = 40000;
    repeat (window) @(posedge clk);

    // Port rate
    total = 0;
    foreach (flows[index]) total += granted_bytes[flows[index]] - start_bytes[index];
    expected = port_rate_bytes(0) * real'(window);
    $display("  %s: %0d bytes granted, %0.0f at the port rate", name, total, expected);
    check(real'(total) <= expected * 1.005 + 2.0 * credit_of()
          && real'(total) >= expected * 0.995 - 2.0 * credit_of(),
          $sformatf("%s: %0d bytes granted, %0.0f at the port rate", name, total, expected));

    // Shares by quanta. A share is off by one credit plus twice the child's quantum, and a
    // quantum is doubled to at most two credits.
    if (flows.size() > 1) begin
      int weight_sum;
      weight_sum = 0;
      foreach (quanta[index]) weight_sum += quanta[index];
      foreach (flows[index]) begin
        real due;
        real got;
        due = real'(total) * real'(quanta[index]) / real'(weight_sum);
        got = real'(granted_bytes[flows[index]] - start_bytes[index]);
        $display("  quantum %0d: %0.0f bytes, %0.0f due", quanta[index], got, due);
        check(got <= due * 1.04 + 5.0 * credit_of() && got >= due * 0.96 - 5.0 * credit_of(),
              $sformatf("%s: child of quantum %0d took %0.0f bytes, %0.0f due", name, quanta[index],
                        got, due));
      end
    end
  endtask

  // A burst of one child that is strict against a saturated weighted one. The strict child
  // must take every grant from its first on, so the weighted flows gain at most the attempts
  // already in flight.
  task automatic strict_burst(string name, int strict_flows[$], int weighted_flows[$], int packet_bytes,
                              int burst_credits, real rate_bytes);
    longint start_grants[NUM_FLOWS];
    longint strict_grants;
    longint weighted_grants;
    longint first;
    longint elapsed;
    longint limit;
    int     goal;
    backlog(weighted_flows, packet_bytes, 40000);
    repeat (3000) @(posedge clk);
    foreach (strict_flows[index]) begin
      longint bytes;
      bytes = longint'(burst_credits) * credit_of();
      if (packet_bytes == 0) begin
        send_status(strict_flows[index], bytes, 1, 0, 0);
      end else begin
        for (int packet = 0; packet < bytes / packet_bytes; packet++) begin
          append_packet(strict_flows[index], packet_bytes);
        end
      end
    end
    goal  = burst_credits * strict_flows.size();
    limit = cycle + 200000;
    strict_grants = 0;
    while (strict_grants == 0 && cycle < limit) begin
      @(posedge clk);
      foreach (strict_flows[index]) strict_grants += grants[strict_flows[index]];
    end
    first = cycle;
    foreach (weighted_flows[index]) start_grants[weighted_flows[index]] = grants[weighted_flows[index]];
    while (strict_grants < goal && cycle < limit) begin
      @(posedge clk);
      strict_grants = 0;
      foreach (strict_flows[index]) strict_grants += grants[strict_flows[index]];
    end
    elapsed = cycle - first;
    weighted_grants = 0;
    foreach (weighted_flows[index]) begin
      weighted_grants += grants[weighted_flows[index]] - start_grants[weighted_flows[index]];
    end
    $display("  %s: %0d strict grants in %0d cycles, %0.0f at the rate, %0d weighted grants beside them",
             name, strict_grants, elapsed, real'(goal - 1) * real'(credit_of()) / rate_bytes,
             weighted_grants);
    check(strict_grants == goal, $sformatf("%s: strict flows got %0d of %0d grants", name, strict_grants, goal));
    check(weighted_grants <= 3, $sformatf("%s: %0d weighted grants beside a strict burst", name,
                                          weighted_grants));
    check(real'(elapsed) <= 1.1 * real'(goal - 1) * real'(credit_of()) / rate_bytes + 100.0,
          $sformatf("%s: burst took %0d cycles", name, elapsed));
  endtask

  // A strict class against a weighted class of the same port, under the port shaper
  task automatic test_strict_class_shaped();
    int strict_flows[$];
    int weighted_flows[$];
    $display("test strict class under a shaped port");
    default_config();
    cfg.ecs_flow_quota = 16'hFFFF;
    cfg.credit_size = CREDIT_1024;
    sources_send = 1'b0;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    cfg.ecs_port_rate[12*2+:12] = 12'd200;
    cfg.ecs_class_strict = 8'b0000_0010;
    weighted_flows.push_back(flow_of(2, 0, 3));
    weighted_flows.push_back(flow_of(2, 0, 4));
    strict_flows.push_back(flow_of(2, 1, 7));
    strict_burst("strict class", strict_flows, weighted_flows, 0, 40, port_rate_bytes(2));
  endtask

  // A strict port against a backlogged port while the cell shaper binds
  task automatic test_strict_port_cells();
    int strict_flows[$];
    int weighted_flows[$];
    $display("test strict port under the cell shaper");
    default_config();
    cfg.ecs_flow_quota = 16'hFFFF;
    aging_time   = 0;
    refresh_time = 0;
    restart();
    cfg.breakout        = 7'h01;
    cfg.ecs_overspeed   = 8'd255;
    cfg.ecs_port_strict = 8'h10;
    for (int source = 0; source < 4; source++) weighted_flows.push_back(flow_of(0, 0, 1 + source));
    strict_flows.push_back(flow_of(4, 0, 10));
    strict_flows.push_back(flow_of(4, 0, 11));
    // One cell per cycle at 64 bytes a cell
    strict_burst("strict port", strict_flows, weighted_flows, 64, 40, 64.0);
  endtask

  // Run every case
  initial begin
    int rounds;
    rounds = 6;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    $display("seed %0d, %0d random rounds", seed, rounds);
    default_config();
    rst_n = 1'b0;
    test_single_flow();
    test_single_flow_rate(CELL_SIZE_256, CREDIT_2048);
    test_single_flow_rate(CELL_SIZE_128, CREDIT_512);
    test_stale_status();
    test_aged_credit();
    test_shares();
    test_grant_rate(8, 8);
    test_grant_rate(1, 1);
    test_source_table();
    test_source_quanta();
    test_port_quanta(CREDIT_4096, 786);
    test_port_quanta(CREDIT_512, 702);
    test_quanta_yield(1'b0);
    test_quanta_yield(1'b1);
    test_small_quanta(LEVEL_SOURCE, '{3});
    test_small_quanta(LEVEL_SOURCE, '{7});
    test_small_quanta(LEVEL_SOURCE, '{62});
    test_small_quanta(LEVEL_SOURCE, '{3, 7});
    test_small_quanta(LEVEL_CLASS, '{3});
    test_small_quanta(LEVEL_CLASS, '{3, 7});
    test_small_quanta(LEVEL_PORT, '{3});
    test_small_quanta(LEVEL_CLASS, '{0});
    test_small_quanta(LEVEL_PORT, '{0});
    test_strict_class_shaped();
    test_strict_port_cells();
    test_strict_front_pick();
    test_link_throttle();
    test_buffer_throttle();
    test_cell_shaper("64-byte packets", 64, CELL_SIZE_128, CREDIT_512);
    test_cell_shaper("64-byte packets, 4096-byte credit", 64, CELL_SIZE_192, CREDIT_4096);
    test_cell_shaper("1500-byte packets in 128-byte cells", 1500, CELL_SIZE_128, CREDIT_1024);
    test_cell_shaper("256-byte packets in 256-byte cells", 256, CELL_SIZE_256, CREDIT_2048);
    test_port_shaping("four 2-lane ports, one rated at half a lane", 7'h07, 20, 4, 128, '{0, 2, 4, 6});
    test_port_shaping("one 8-lane port", 7'h00, 12, -1, 0, '{0});
    test_port_shaping("4-lane, 2-lane and two 1-lane ports, one rated at 0.39 lane", 7'h45, 18, 7, 100, '{0, 4, 6, 7});
    test_shaper_credit_change();
    test_sparse_shaping();
    test_peer_reset();
    test_quota();
    test_reported_cells();
    test_packet_in_flight();
    test_lost_cell();
    test_lost_status();
    test_reset_traffic();
    test_opening_room();
    test_permit_room("permit slots, pool of one, one lossless class", 1, 8'h01, CELL_SIZE_128);
    test_permit_room("permit slots, pool of four, eight lossless classes", 4, 8'hff, CELL_SIZE_256);
    test_flood("flood of maximum packets from 120 sources", 120, 2048, 0, 7680);
    test_flood("flood into a paused port without a queue threshold", 120, 8191, 30000, 7680);
    test_flood("flood into a paused port held only by the buffer bound", 120, 16383, 30000, 16383);
    for (int round = 0; round < rounds; round++) test_random(round);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

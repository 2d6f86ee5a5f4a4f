// Permit unit testbench

`timescale 1ns / 1ps

module tb_mcp;
  import bvx_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int PEERS = 8;
  localparam int OWN = 5;
  localparam int OTHER_HOME = 9;

  logic        clk;
  logic        rst_n;
  config_t     cfg;
  mcp_events_t events;
  longint      cycle;

  bvx_msg_if message_in (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_msg_if message_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_permit_if permit (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_mc_done_if done (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_mcp u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .permit(permit.permits),
      .done(done.permits),
      .message_in(message_in.sink),
      .message_out(message_out.source),
      .events(events)
  );

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #1 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[tb_mcp] watchdog expired at cycle %0d", cycle);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  // Result bookkeeping
  int passed;
  int failed;
  int test_errors;

  task automatic error(string text);
    test_errors++;
    if (test_errors <= 12) $display("[tb_mcp] cycle %0d ERROR %s", cycle, text);
  endtask

  task automatic check(bit condition, string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[tb_mcp] cycle %0d FAIL %s", cycle, text);
    end
  endtask

  // Seeded random numbers
  int unsigned seed;

  function automatic int draw(int range);
    seed = seed * 32'd1664525 + 32'd1013904223;
    return int'((seed >> 8) % range);
  endfunction

  // Stimulus knobs
  int out_ready_percent;
  int latency_min;
  int latency_spread;
  int pool;
  int home;
  int peer_hold_max;
  int peer_ask_permille;
  bit peers_ask;
  int members_max;
  int own_member_percent;
  int bind_percent;
  int done_percent;
  int report_percent;
  int asks_to_drop;
  int asks_seen;
  longint ask_cycles[$];

  // Messages on their way through the fabric. A done message that completes a packet names
  // its class, so that the free it allows can be told from an early one.
  typedef struct {
    longint        due;
    peer_message_t message;
    int            completes;
  } flight_t;

  flight_t toward_device[$];
  flight_t toward_peers[$];

  // Home model, used when a peer holds the pool
  int      home_free       [NUM_CLASSES];
  bit      home_asked      [NUM_CLASSES];
  int      returns_allowed [NUM_CLASSES];

  // Peer source models, used when the device holds the pool
  int      peer_held       [PEERS][NUM_CLASSES];
  bit      peer_asking     [PEERS][NUM_CLASSES];
  longint  peer_release    [PEERS][NUM_CLASSES][$];
  int      peer_gives      [PEERS][NUM_CLASSES];
  int      frees_in_flight [NUM_CLASSES];

  // Packets of the device and the done reports they still need
  typedef struct {
    int tclass;
    int packet_seq;
    int members;
    int done_sent;
    bit own_member;
  } packet_t;

  packet_t bound[$];
  int      completed_unfreed [NUM_CLASSES];
  int      waiting_packets   [NUM_CLASSES];
  int      in_flight         [NUM_CLASSES];
  longint  last_bind         [NUM_CLASSES];
  int      packets_bound;
  int      packets_freed;
  int      next_seq;

  // Done reports from the own reassembly that the device must forward
  typedef struct {
    int source;
    int tclass;
    int packet_seq;
  } report_t;

  report_t reports_expected[$];
  report_t own_reports[$];
  int      reports_to_send;

  // Counts seen at the outputs
  int      gives_seen;
  int      given_events;
  int      unmatched_events;

  function automatic peer_message_t make_message(int peer, msg_type_e kind, int tclass, int packet_seq);
    permit_message_t fields;
    fields            = '0;
    fields.msg_type   = kind;
    fields.tclass     = CLASS_W'(tclass);
    fields.packet_seq = SEQ_W'(packet_seq);
    return '{peer: ADAPTER_W'(peer), message: message_t'(fields)};
  endfunction

  task automatic send_to_device(int from, msg_type_e kind, int tclass, int packet_seq, int completes);
    flight_t item;
    item.due       = cycle + latency_min + draw(latency_spread + 1);
    item.message   = make_message(from, kind, tclass, packet_seq);
    item.completes = completes;
    toward_device.push_back(item);
  endtask

  // Clear the model
  task automatic clear_model();
    toward_device.delete();
    toward_peers.delete();
    bound.delete();
    reports_expected.delete();
    own_reports.delete();
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      home_free[tclass]         = cfg.lossless[tclass] ? pool : 0;
      home_asked[tclass]        = 1'b0;
      returns_allowed[tclass]   = 0;
      completed_unfreed[tclass] = 0;
      waiting_packets[tclass]   = 0;
      frees_in_flight[tclass]   = 0;
      in_flight[tclass]         = 0;
      last_bind[tclass]         = -10;
      for (int peer = 0; peer < PEERS; peer++) begin
        peer_held[peer][tclass]   = 0;
        peer_asking[peer][tclass] = 1'b0;
        peer_gives[peer][tclass]  = 0;
        peer_release[peer][tclass].delete();
      end
    end
    packets_bound    = 0;
    packets_freed    = 0;
    asks_seen        = 0;
    asks_to_drop     = 0;
    ask_cycles.delete();
    reports_to_send  = 0;
    gives_seen       = 0;
    given_events     = 0;
    unmatched_events = 0;
    test_errors      = 0;
  endtask

  // Deliver a message from the device to its peer model
  task automatic deliver_to_peer(peer_message_t message);
    permit_message_t fields;
    int              peer;
    int              tclass;
    fields = permit_message_t'(message.message);
    peer   = int'(message.peer);
    tclass = int'(fields.tclass);
    if (peer == OWN) error("a message for the device itself left on the link");
    case (fields.msg_type)
      MSG_PERMIT_ASK: begin
        asks_seen++;
        ask_cycles.push_back(cycle);
        if (asks_to_drop > 0) begin
          asks_to_drop--;
          return;
        end
        if (home == OWN || peer != home) error($sformatf("ask sent to %0d while the home is %0d", peer, home));
        if (!cfg.lossless[tclass]) error($sformatf("ask for lossy class %0d", tclass));
        home_asked[tclass] = 1'b1;
      end
      MSG_PERMIT_FREE: begin
        if (home == OWN || peer != home) begin
          error($sformatf("free sent to %0d while the home is %0d", peer, home));
        end else if (returns_allowed[tclass] > 0) begin
          returns_allowed[tclass]--;
        end else if (completed_unfreed[tclass] == 0) begin
          error($sformatf("class %0d permit freed before all members reported its packet", tclass));
        end else begin
          completed_unfreed[tclass]--;
          packets_freed++;
        end
        home_free[tclass]++;
        if (home_free[tclass] > pool) error($sformatf("home pool of class %0d above %0d", tclass, pool));
      end
      MSG_PERMIT_GIVE: begin
        if (home != OWN || peer >= PEERS) begin
          error($sformatf("give to %0d from a device that is not the home", peer));
        end else begin
          if (!peer_asking[peer][tclass]) error($sformatf("give to %0d class %0d, which did not ask", peer, tclass));
          peer_asking[peer][tclass] = 1'b0;
          peer_held[peer][tclass]++;
          peer_gives[peer][tclass]++;
          gives_seen++;
          peer_release[peer][tclass].push_back(cycle + 1 + draw(peer_hold_max));
        end
      end
      MSG_MC_DONE: ;
      default: error($sformatf("message of type %0d", fields.msg_type));
    endcase
  endtask

  // Done messages leave in the order of the reports
  task automatic check_done_order(peer_message_t message);
    permit_message_t fields;
    report_t         expected;
    fields = permit_message_t'(message.message);
    if (fields.msg_type != MSG_MC_DONE) return;
    if (reports_expected.size() == 0) begin
      error($sformatf("done message to %0d with no report from reassembly", message.peer));
      return;
    end
    expected = reports_expected.pop_front();
    if (expected.source != int'(message.peer) || expected.tclass != int'(fields.tclass)
        || expected.packet_seq != int'(fields.packet_seq)) begin
      error($sformatf("done to %0d class %0d packet %0d, expected %0d class %0d packet %0d", message.peer,
                      fields.tclass, fields.packet_seq, expected.source, expected.tclass, expected.packet_seq));
    end
  endtask

  // Take what the device offered in the cycle that ends now
  task automatic sample_outputs();
    if (message_out.valid && message_out.ready) begin
      flight_t item;
      item.due       = cycle + latency_min + draw(latency_spread + 1);
      item.message   = message_out.message;
      item.completes = -1;
      toward_peers.push_back(item);
      check_done_order(message_out.message);
    end
    if (message_in.valid && message_in.ready) begin
      flight_t         item;
      permit_message_t fields;
      item   = toward_device.pop_front();
      fields = permit_message_t'(item.message.message);
      if (item.completes >= 0) completed_unfreed[item.completes]++;
      if (fields.msg_type == MSG_PERMIT_FREE && home == OWN) frees_in_flight[fields.tclass]--;
    end
    if (events.given) given_events++;
    if (events.unmatched) unmatched_events++;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      int held_by_peers;
      held_by_peers = frees_in_flight[tclass];
      for (int peer = 0; peer < PEERS; peer++) held_by_peers += peer_held[peer][tclass];
      if (home == OWN && held_by_peers > pool) begin
        error($sformatf("peers hold %0d permits of class %0d from a pool of %0d", held_by_peers, tclass, pool));
      end
    end
  endtask

  // Deliver one due message to the peers
  task automatic step_fabric();
    foreach (toward_peers[index]) begin
      if (toward_peers[index].due <= cycle) begin
        deliver_to_peer(toward_peers[index].message);
        toward_peers.delete(index);
        break;
      end
    end
  endtask

  // Peer home answers the device
  task automatic step_home();
    if (home == OWN) return;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      if (home_asked[tclass] && home_free[tclass] > 0) begin
        home_asked[tclass] = 1'b0;
        home_free[tclass]--;
        send_to_device(home, MSG_PERMIT_GIVE, tclass, 0, -1);
      end
    end
  endtask

  // Peer sources ask the device for permits and return them
  task automatic step_peer_sources();
    if (home != OWN) return;
    for (int peer = 0; peer < PEERS; peer++) begin
      if (peer == OWN) continue;
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        if (!cfg.lossless[tclass]) continue;
        if (peer_release[peer][tclass].size() != 0 && peer_release[peer][tclass][0] <= cycle) begin
          void'(peer_release[peer][tclass].pop_front());
          peer_held[peer][tclass]--;
          frees_in_flight[tclass]++;
          send_to_device(peer, MSG_PERMIT_FREE, tclass, 0, -1);
        end
        if (peers_ask && !peer_asking[peer][tclass] && peer_held[peer][tclass] < PERMITS_PER_SOURCE
            && draw(1000) < peer_ask_permille) begin
          peer_asking[peer][tclass] = 1'b1;
          send_to_device(peer, MSG_PERMIT_ASK, tclass, 0, -1);
        end
      end
    end
  endtask

  // Members report a bound packet done, one report at a time
  task automatic step_members();
    int      index;
    packet_t item;
    if (bound.size() == 0 || draw(100) >= done_percent) return;
    index = draw(bound.size());
    item  = bound[index];
    if (item.own_member && item.done_sent == item.members - 1) begin
      report_t report;
      report.source     = OWN;
      report.tclass     = item.tclass;
      report.packet_seq = item.packet_seq;
      own_reports.push_back(report);
    end else begin
      int member;
      member = (OWN + 1 + item.done_sent) % PEERS;
      if (member == OWN) member = (member + 1) % PEERS;
      send_to_device(member, MSG_MC_DONE, item.tclass, item.packet_seq,
                     (item.done_sent == item.members - 1) ? item.tclass : -1);
    end
    item.done_sent++;
    if (item.done_sent == item.members) begin
      bound.delete(index);
      in_flight[item.tclass]--;
    end else begin
      bound[index] = item;
    end
  endtask

  // Dispatcher: a waiting packet of a class binds a permit when one is available. The
  // available bits reflect a bind one cycle after the bind, so a class binds at most every
  // other cycle here.
  task automatic step_dispatcher();
    permit.bind_valid <= 1'b0;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) permit.wanted[tclass] <= waiting_packets[tclass] > 0;
    if (!cfg.mc_permit_enable || draw(100) >= bind_percent) return;
    for (int offset = 0; offset < NUM_CLASSES; offset++) begin
      int      tclass;
      packet_t item;
      tclass = (int'(cycle) + offset) % NUM_CLASSES;
      if (!cfg.lossless[tclass] || waiting_packets[tclass] == 0 || !permit.available[tclass]
          || cycle - last_bind[tclass] < 2) begin
        continue;
      end
      item.tclass     = tclass;
      item.packet_seq = next_seq;
      item.members    = draw(members_max + 1);
      item.done_sent  = 0;
      item.own_member = item.members > 0 && draw(100) < own_member_percent;
      next_seq        = (next_seq + 1 + draw(40)) % 65536;
      waiting_packets[tclass]--;
      last_bind[tclass] = cycle;
      packets_bound++;
      in_flight[tclass]++;
      if (in_flight[tclass] > PERMITS_PER_SOURCE) begin
        error($sformatf("class %0d has %0d packets in flight", tclass, in_flight[tclass]));
      end
      permit.bind_valid      <= 1'b1;
      permit.bind_class      <= CLASS_W'(tclass);
      permit.bind_packet_seq <= SEQ_W'(item.packet_seq);
      permit.bind_members    <= (ADAPTER_W + 1)'(item.members);
      if (item.members == 0) begin
        completed_unfreed[tclass]++;
        in_flight[tclass]--;
      end else begin
        bound.push_back(item);
      end
      break;
    end
  endtask

  // Own reassembly reports packets of the device and of other sources
  task automatic step_reassembly();
    done.valid <= 1'b0;
    if (own_reports.size() != 0) begin
      report_t report;
      report = own_reports.pop_front();
      completed_unfreed[report.tclass]++;
      done.valid      <= 1'b1;
      done.source     <= ADAPTER_W'(report.source);
      done.tclass     <= CLASS_W'(report.tclass);
      done.packet_seq <= SEQ_W'(report.packet_seq);
    end else if (reports_to_send > 0 && draw(100) < report_percent) begin
      report_t report;
      report.source     = draw(PEERS);
      if (report.source == OWN) report.source = OTHER_HOME + 1;
      report.tclass     = draw(NUM_CLASSES);
      report.packet_seq = draw(65536);
      reports_expected.push_back(report);
      reports_to_send--;
      done.valid      <= 1'b1;
      done.source     <= ADAPTER_W'(report.source);
      done.tclass     <= CLASS_W'(report.tclass);
      done.packet_seq <= SEQ_W'(report.packet_seq);
    end
  endtask

  // Offer the next message to the device and take messages at random
  task automatic drive_inputs();
    if (toward_device.size() != 0 && toward_device[0].due <= cycle) begin
      message_in.valid   <= 1'b1;
      message_in.message <= toward_device[0].message;
    end else begin
      message_in.valid <= 1'b0;
    end
    message_out.ready <= draw(100) < out_ready_percent;
  endtask

  always @(posedge clk) begin
    if (!rst_n || !cfg.run) begin
      message_in.valid  <= 1'b0;
      message_out.ready <= 1'b0;
      permit.bind_valid <= 1'b0;
      permit.wanted     <= '0;
      done.valid        <= 1'b0;
    end else begin
      sample_outputs();
      step_fabric();
      step_home();
      step_peer_sources();
      step_members();
      step_dispatcher();
      step_reassembly();
      drive_inputs();
    end
  end

  // Configuration
  task automatic default_config();
    cfg                  = '0;
    cfg.adapter_id       = ADAPTER_W'(OWN);
    cfg.num_classes      = 4'd8;
    cfg.lossless         = 8'b1010_0110;
    cfg.mc_permit_enable = 1'b1;
    pool                 = 2;
    home                 = OTHER_HOME;
    out_ready_percent    = 70;
    latency_min          = 5;
    latency_spread       = 60;
    peer_hold_max        = 200;
    peer_ask_permille    = 20;
    peers_ask            = 1'b0;
    members_max          = 6;
    own_member_percent   = 30;
    bind_percent         = 50;
    done_percent         = 20;
    report_percent       = 10;
  endtask

  task automatic apply_permit_config();
    cfg.mc_permit_home = ADAPTER_W'(home);
    cfg.mc_permit_pool = PERMIT_POOL_W'(pool);
  endtask

  // Reset the unit and start the run
  task automatic restart();
    apply_permit_config();
    cfg.run = 1'b0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    clear_model();
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    cfg.run = 1'b1;
  endtask

  // Wait until nothing is left to do
  function automatic bit idle();
    int waiting;
    waiting = 0;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      waiting += waiting_packets[tclass];
      for (int peer = 0; peer < PEERS; peer++) waiting += peer_release[peer][tclass].size();
    end
    return waiting == 0 && bound.size() == 0 && toward_device.size() == 0 && toward_peers.size() == 0
           && own_reports.size() == 0 && reports_to_send == 0 && !message_out.valid;
  endfunction

  task automatic settle(string name, longint limit);
    longint start;
    int     quiet;
    start = cycle;
    quiet = 0;
    while (quiet < 200 && cycle - start < limit) begin
      @(posedge clk);
      quiet = idle() ? quiet + 1 : 0;
    end
    check(quiet >= 200, $sformatf("%s: traffic did not settle within %0d cycles", name, limit));
  endtask

  // Permits of a class held by the device, bound or not
  function automatic int device_permits(int tclass);
    int total;
    total = int'(u_dut.held[tclass]);
    for (int slot = 0; slot < PERMITS_PER_SOURCE; slot++) total += int'(u_dut.bound_valid[tclass][slot]);
    return total;
  endfunction

  // Check that every permit is back where it belongs
  task automatic check_conserved(string name);
    int lost;
    lost = 0;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      int expected;
      int seen;
      expected = (cfg.lossless[tclass] || home == OWN) ? pool : 0;
      if (home == OWN) seen = int'(u_dut.pool_free[tclass]) + device_permits(tclass);
      else seen = home_free[tclass] + device_permits(tclass);
      if (seen != expected) begin
        $display("  class %0d: %0d permits accounted for, pool %0d", tclass, seen, expected);
        lost++;
      end
      if (device_permits(tclass) != int'(u_dut.held[tclass])) begin
        $display("  class %0d: a bound packet is still held at the end", tclass);
        lost++;
      end
    end
    check(lost == 0, $sformatf("%s: permits not conserved", name));
  endtask

  task automatic check_errors(string name);
    check(test_errors == 0, $sformatf("%s: %0d errors", name, test_errors));
    test_errors = 0;
  endtask

  // The device as a source with a peer home, with done reports of other sources beside it
  task automatic test_source(string name, int packets, int pool_size, int ready_percent);
    $display("test %s", name);
    default_config();
    pool              = pool_size;
    out_ready_percent = ready_percent;
    restart();
    reports_to_send = packets / 2;
    for (int count = 0; count < packets; count++) begin
      int tclass;
      tclass = draw(NUM_CLASSES);
      if (cfg.lossless[tclass]) waiting_packets[tclass]++;
    end
    settle(name, 400_000);
    $display("  %0d packets bound, %0d freed at the home, %0d unmatched", packets_bound, packets_freed,
             unmatched_events);
    check(packets_bound > 0 && packets_freed == packets_bound,
          $sformatf("%s: %0d packets bound, %0d freed", name, packets_bound, packets_freed));
    check(reports_expected.size() == 0, $sformatf("%s: %0d done reports not forwarded", name,
                                                  reports_expected.size()));
    check(unmatched_events == 0, $sformatf("%s: %0d unmatched messages", name, unmatched_events));
    check_conserved(name);
    check_errors(name);
  endtask

  // The device holds the pool and is a source as well, so its own messages take the loop
  task automatic test_home(string name, int packets, int pool_size, int ask_permille);
    int gives_total;
    $display("test %s", name);
    default_config();
    home              = OWN;
    pool              = pool_size;
    peers_ask         = 1'b1;
    peer_ask_permille = ask_permille;
    restart();
    for (int count = 0; count < packets; count++) begin
      int tclass;
      tclass = draw(NUM_CLASSES);
      if (cfg.lossless[tclass]) waiting_packets[tclass]++;
    end
    repeat (60_000) @(posedge clk);
    peers_ask = 1'b0;
    settle(name, 400_000);
    gives_total = 0;
    for (int peer = 0; peer < PEERS; peer++) begin
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) gives_total += peer_gives[peer][tclass];
    end
    $display("  %0d own packets bound, %0d gives to peers, %0d gives counted, %0d unmatched", packets_bound,
             gives_total, given_events, unmatched_events);
    check(gives_total > 0 && packets_bound > 0, $sformatf("%s: no permits went round", name));
    check(given_events >= gives_total + packets_bound,
          $sformatf("%s: %0d gives counted for %0d peer gives and %0d own packets", name, given_events,
                    gives_total, packets_bound));
    check(unmatched_events == 0, $sformatf("%s: %0d unmatched messages", name, unmatched_events));
    check_conserved(name);
    check_errors(name);
  endtask

  // A pool of one goes round every asking source in turn. A source whose first ask arrives
  // late misses one turn, and the end of the run cuts one round short, so two gives apart is
  // the bound.
  task automatic test_round_robin();
    int low;
    int high;
    $display("test round robin of a pool of one");
    default_config();
    home              = OWN;
    pool              = 1;
    cfg.lossless      = 8'h08;
    peers_ask         = 1'b1;
    peer_ask_permille = 1000;
    peer_hold_max     = 20;
    restart();
    repeat (40_000) @(posedge clk);
    peers_ask = 1'b0;
    settle("round robin", 100_000);
    low  = 1 << 30;
    high = 0;
    for (int peer = 0; peer < PEERS; peer++) begin
      if (peer == OWN) continue;
      if (peer_gives[peer][3] < low) low = peer_gives[peer][3];
      if (peer_gives[peer][3] > high) high = peer_gives[peer][3];
    end
    $display("  gives per source between %0d and %0d, %0d counted", low, high, given_events);
    check(low > 20 && high - low <= 2, $sformatf("round robin: gives per source between %0d and %0d", low, high));
    check(given_events == gives_seen, $sformatf("round robin: %0d gives counted, %0d seen", given_events, gives_seen));
    check_conserved("round robin");
    check_errors("round robin");
  endtask

  // The home still gives when the adapter ID and LOSSLESS are written after MC_PERMIT, as the
  // bring-up of a device does
  task automatic test_enable_order();
    $display("test adapter ID and lossless classes written after the enable");
    default_config();
    home              = OWN;
    pool              = 1;
    peer_ask_permille = 1000;
    peer_hold_max     = 20;
    cfg.adapter_id    = '0;
    cfg.lossless      = '0;
    restart();

    // Write the ID, then the classes
    repeat (20) @(posedge clk);
    cfg.adapter_id = ADAPTER_W'(OWN);
    repeat (20) @(posedge clk);
    cfg.lossless = 8'h41;
    repeat (4) @(posedge clk);

    // Let the peers ask
    peers_ask = 1'b1;
    repeat (20_000) @(posedge clk);
    peers_ask = 1'b0;
    settle("enable order", 100_000);
    $display("  %0d gives seen", gives_seen);
    check(gives_seen > 20, $sformatf("enable order: %0d gives seen", gives_seen));
    check(given_events == gives_seen, $sformatf("enable order: %0d gives counted, %0d seen", given_events, gives_seen));
    check_conserved("enable order");
    check_errors("enable order");
  endtask

  // Messages that find no state are counted and change nothing
  task automatic test_unmatched();
    int expected;
    $display("test unmatched permit messages");
    default_config();
    out_ready_percent = 100;
    restart();
    expected = 0;

    // Done for a packet never bound
    send_to_device(3, MSG_MC_DONE, 1, 1234, -1);
    expected++;

    // Free and ask at an adapter that is not the home
    send_to_device(3, MSG_PERMIT_FREE, 1, 0, -1);
    send_to_device(3, MSG_PERMIT_ASK, 2, 0, -1);
    expected += 2;

    // Give that nobody asked for goes back to the home
    home_free[5]--;
    returns_allowed[5]++;
    send_to_device(home, MSG_PERMIT_GIVE, 5, 0, -1);
    expected++;
    settle("unmatched", 10_000);
    check(unmatched_events == expected, $sformatf("unmatched: %0d counted, %0d expected", unmatched_events, expected));
    check(returns_allowed[5] == 0, "unmatched: an unasked give was not returned");
    check_conserved("unmatched");

    // Free above the pool at the home
    home = OWN;
    restart();
    send_to_device(2, MSG_PERMIT_FREE, 1, 0, -1);
    send_to_device(2, MSG_PERMIT_ASK, 0, 0, -1);
    settle("unmatched at the home", 10_000);
    check(unmatched_events == 2, $sformatf("unmatched at the home: %0d counted, 2 expected", unmatched_events));
    check(int'(u_dut.pool_free[1]) == pool, "unmatched at the home: a free raised the pool");
    check_errors("unmatched");
  endtask

  // With permits off every class is available and permit messages are dropped and counted
  task automatic test_disabled();
    $display("test permits disabled");
    default_config();
    cfg.mc_permit_enable = 1'b0;
    restart();
    check(permit.available == '1, "disabled: a class is not available");
    send_to_device(home, MSG_PERMIT_GIVE, 1, 0, -1);
    send_to_device(3, MSG_MC_DONE, 1, 77, -1);
    repeat (200) @(posedge clk);
    check(unmatched_events == 2, $sformatf("disabled: %0d unmatched, 2 expected", unmatched_events));
    check(!message_out.valid && toward_peers.size() == 0, "disabled: a message was sent");
    check_errors("disabled");
  endtask

  // A lost ask is sent again after one to two periods of the repeat timer
  task automatic test_lost_ask();
    longint gap;
    $display("test lost ask");
    default_config();
    pool = 1;
    restart();
    asks_to_drop       = 1;
    waiting_packets[1] = 1;
    settle("lost ask", 300_000);
    gap = (ask_cycles.size() >= 2) ? ask_cycles[1] - ask_cycles[0] : 0;
    $display("  %0d asks, the second %0d cycles after the first", asks_seen, gap);
    check(asks_seen == 2 && gap >= 65536 && gap < 2 * 65536 + 200,
          $sformatf("lost ask: %0d asks, %0d cycles apart", asks_seen, gap));
    check(packets_bound == 1 && packets_freed == 1, "lost ask: the packet did not go through");
    check_conserved("lost ask");
    check_errors("lost ask");
  endtask

  // Reset in mid traffic, then a clean run
  task automatic test_reset_traffic();
    $display("test reset under traffic");
    default_config();
    restart();
    reports_to_send = 200;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) if (cfg.lossless[tclass]) waiting_packets[tclass] = 50;
    repeat (3000 + draw(2000)) @(posedge clk);
    restart();
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) if (cfg.lossless[tclass]) waiting_packets[tclass] = 20;
    reports_to_send = 40;
    settle("reset under traffic", 200_000);
    check(packets_freed == packets_bound && packets_bound == 20 * $countones(cfg.lossless),
          $sformatf("reset under traffic: %0d bound, %0d freed", packets_bound, packets_freed));
    check(unmatched_events == 0, $sformatf("reset under traffic: %0d unmatched", unmatched_events));
    check_conserved("reset under traffic");
    check_errors("reset under traffic");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    seed   = 1;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    default_config();
    rst_n = 1'b0;
    test_disabled();
    test_unmatched();
    test_source("device as a source, pool of two", 3000, 2, 70);
    test_source("device as a source, pool of one, slow output", 200, 1, 20);
    test_source("device as a source, pool of fifteen", 2000, 15, 100);
    test_home("device as the home and a source, pool of three", 300, 3, 20);
    test_home("device as the home, pool of one, busy peers", 100, 1, 100);
    test_round_robin();
    test_enable_order();
    test_lost_ask();
    test_reset_traffic();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

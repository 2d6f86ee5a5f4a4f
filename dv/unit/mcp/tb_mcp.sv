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

  bvx_flush_if flush_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if reset_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  mcp_status_t status;

  bvx_mcp u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .permit(permit.permits),
      .done(done.permits),
      .message_in(message_in.sink),
      .message_out(message_out.source),
      .flush(flush_bus.queue),
      .peer_reset(reset_bus.observer),
      .events(events),
      .status(status)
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
  int members_min;
  int members_max;
  int forced_bind;
  int own_member_percent;
  int bind_percent;
  int done_percent;
  int report_percent;
  int last_delay_max;
  int asks_to_drop;
  int asks_seen;
  int frees_to_drop;
  longint ask_cycles[$];

  // Messages on their way through the fabric. A done message names the packet it reports.
  typedef struct {
    longint        due;
    peer_message_t message;
    int            packet;
  } flight_t;

  flight_t toward_device[$];
  flight_t toward_peers[$];

  // Home model, used when a peer holds the pool
  bit      home_out        [NUM_CLASSES][16];
  int      home_gen        [NUM_CLASSES][16];
  bit      home_asked      [NUM_CLASSES];
  int      returns_allowed [NUM_CLASSES];
  int      early_allowed   [NUM_CLASSES];
  int      home_gives;

  // Peer source models, used when the device holds the pool
  int      peer_held       [PEERS][NUM_CLASSES];
  bit      peer_asking     [PEERS][NUM_CLASSES];
  longint  peer_release    [PEERS][NUM_CLASSES][$];
  int      peer_tags       [PEERS][NUM_CLASSES][$];
  int      peer_gives      [PEERS][NUM_CLASSES];
  int      frees_in_flight [NUM_CLASSES];

  // Packets of the device, the done reports they still need and their last cell
  typedef struct {
    int tclass;
    int packet_seq;
    int members;
    int done_sent;
    int done_arrived;
    bit own_member;
    bit last_sent;
    bit counted;
  } packet_t;

  packet_t packets[int];
  int      reporting[$];
  int      completed_unfreed [NUM_CLASSES];
  int      waiting_packets   [NUM_CLASSES];
  int      in_flight         [NUM_CLASSES];
  longint  last_bind         [NUM_CLASSES];
  int      last_owed         [NUM_CLASSES];
  longint  last_due          [NUM_CLASSES];
  longint  last_cycle        [NUM_CLASSES];
  int      packets_bound;
  int      packets_freed;
  int      next_seq;
  int      next_packet;

  // Done reports from the own reassembly that the device must forward
  typedef struct {
    int source;
    int tclass;
    int packet_seq;
    int packet;
  } report_t;

  report_t reports_expected[$];
  report_t own_reports[$];
  int      reports_to_send;

  // Counts and times seen at the outputs
  int      gives_seen;
  int      given_events;
  int      unmatched_events;
  int      expired_events;
  int      taken_back_events;
  int      cut_events;
  longint  give_in_cycle;
  longint  free_out_cycle;
  longint  give_out_cycle;
  int      frees_out;

  // Member k of a packet, never the device itself
  function automatic int member_of(int k);
    int member;
    member = (OWN + 1 + k) % PEERS;
    if (member == OWN) member = (member + 1) % PEERS;
    return member;
  endfunction

  function automatic peer_message_t make_message(int peer, msg_type_e kind, int tclass, int packet_seq,
                                                 int tag = 0);
    permit_message_t fields;
    fields            = '0;
    fields.msg_type   = kind;
    fields.tclass     = CLASS_W'(tclass);
    fields.packet_seq = SEQ_W'(packet_seq);
    {fields.permit, fields.generation} = PERMIT_TAG_W'(tag);
    return '{peer: ADAPTER_W'(peer), message: message_t'(fields)};
  endfunction

  task automatic send_to_device(int from, msg_type_e kind, int tclass, int packet_seq, int packet, int tag = 0);
    flight_t item;
    item.due     = cycle + latency_min + draw(latency_spread + 1);
    item.message = make_message(from, kind, tclass, packet_seq, tag);
    item.packet  = packet;
    toward_device.push_back(item);
  endtask

  // Count a packet as complete once every member reported it and its last cell left
  task automatic note_progress(int packet);
    packet_t item;
    if (!packets.exists(packet)) return;
    item = packets[packet];
    if (!item.counted && item.last_sent && item.done_arrived == item.members) begin
      completed_unfreed[item.tclass]++;
      item.counted = 1'b1;
    end
    packets[packet] = item;
  endtask

  // Clear the model
  task automatic clear_model();
    toward_device.delete();
    toward_peers.delete();
    packets.delete();
    reporting.delete();
    reports_expected.delete();
    own_reports.delete();
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      for (int number = 0; number < 16; number++) begin
        home_out[tclass][number] = 1'b0;
        home_gen[tclass][number] = 0;
      end
      home_asked[tclass]        = 1'b0;
      returns_allowed[tclass]   = 0;
      early_allowed[tclass]     = 0;
      completed_unfreed[tclass] = 0;
      waiting_packets[tclass]   = 0;
      frees_in_flight[tclass]   = 0;
      in_flight[tclass]         = 0;
      last_bind[tclass]         = -10;
      last_owed[tclass]         = -1;
      last_due[tclass]          = 0;
      last_cycle[tclass]        = -1;
      for (int peer = 0; peer < PEERS; peer++) begin
        peer_held[peer][tclass]   = 0;
        peer_asking[peer][tclass] = 1'b0;
        peer_gives[peer][tclass]  = 0;
        peer_release[peer][tclass].delete();
        peer_tags[peer][tclass].delete();
      end
    end
    packets_bound     = 0;
    packets_freed     = 0;
    asks_seen         = 0;
    asks_to_drop      = 0;
    frees_to_drop     = 0;
    ask_cycles.delete();
    reports_to_send   = 0;
    gives_seen        = 0;
    home_gives        = 0;
    given_events      = 0;
    unmatched_events  = 0;
    expired_events    = 0;
    taken_back_events = 0;
    cut_events        = 0;
    give_in_cycle     = -1;
    free_out_cycle    = -1;
    give_out_cycle    = -1;
    frees_out         = 0;
    test_errors       = 0;
  endtask

  function automatic int home_free(int tclass);
    int count;
    count = 0;
    for (int number = 0; number < pool; number++) if (!home_out[tclass][number]) count++;
    return count;
  endfunction

  // Deliver a message from the device to its peer model
  task automatic deliver_to_peer(peer_message_t message);
    permit_message_t fields;
    int              peer;
    int              tclass;
    int              number;
    int              generation;
    fields     = permit_message_t'(message.message);
    peer       = int'(message.peer);
    tclass     = int'(fields.tclass);
    number     = int'(fields.permit);
    generation = int'(fields.generation);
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
        end else if (number >= pool || !home_out[tclass][number] || home_gen[tclass][number] != generation) begin
          error($sformatf("free of class %0d permit %0d generation %0d, which is not out", tclass, number,
                          generation));
        end else begin
          home_out[tclass][number] = 1'b0;
          if (returns_allowed[tclass] > 0) begin
            returns_allowed[tclass]--;
          end else if (completed_unfreed[tclass] > 0) begin
            completed_unfreed[tclass]--;
            packets_freed++;
          end else if (early_allowed[tclass] > 0) begin
            early_allowed[tclass]--;
          end else begin
            error($sformatf("class %0d permit freed before all members reported its packet", tclass));
          end
        end
      end
      MSG_PERMIT_GIVE: begin
        if (home != OWN || peer >= PEERS) begin
          error($sformatf("give to %0d from a device that is not the home", peer));
        end else begin
          if (!peer_asking[peer][tclass]) error($sformatf("give to %0d class %0d, which did not ask", peer, tclass));
          if (number >= pool) error($sformatf("give of permit %0d from a pool of %0d", number, pool));
          peer_asking[peer][tclass] = 1'b0;
          peer_held[peer][tclass]++;
          peer_gives[peer][tclass]++;
          gives_seen++;
          peer_tags[peer][tclass].push_back(int'({fields.permit, fields.generation}));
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
      flight_t         item;
      permit_message_t fields;
      fields = permit_message_t'(message_out.message.message);
      if (fields.msg_type == MSG_PERMIT_FREE) begin
        frees_out++;
        if (free_out_cycle < 0) free_out_cycle = cycle;
      end
      if (fields.msg_type == MSG_PERMIT_GIVE && give_out_cycle < 0) give_out_cycle = cycle;
      if (fields.msg_type == MSG_PERMIT_FREE && frees_to_drop > 0) begin
        frees_to_drop--;
      end else begin
        item.due     = cycle + latency_min + draw(latency_spread + 1);
        item.message = message_out.message;
        item.packet  = -1;
        toward_peers.push_back(item);
      end
      check_done_order(message_out.message);
    end
    if (message_in.valid && message_in.ready) begin
      flight_t         item;
      permit_message_t fields;
      item   = toward_device.pop_front();
      fields = permit_message_t'(item.message.message);
      if (item.packet >= 0 && packets.exists(item.packet)) begin
        packets[item.packet].done_arrived++;
        note_progress(item.packet);
      end
      if (fields.msg_type == MSG_PERMIT_FREE && home == OWN) frees_in_flight[fields.tclass]--;
      if (fields.msg_type == MSG_PERMIT_GIVE && give_in_cycle < 0) give_in_cycle = cycle;
    end
    if (events.given) given_events++;
    if (events.unmatched) unmatched_events++;
    if (events.expired) expired_events++;
    if (events.taken_back) taken_back_events++;
    if (events.cut) cut_events++;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      int held_by_peers;
      held_by_peers = frees_in_flight[tclass];
      for (int peer = 0; peer < PEERS; peer++) held_by_peers += peer_held[peer][tclass];
      if (home == OWN && held_by_peers > pool + taken_back_events) begin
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

  // Peer home answers the device with its lowest free permit
  task automatic step_home();
    if (home == OWN) return;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      if (home_asked[tclass] && home_free(tclass) > 0) begin
        for (int number = 0; number < pool; number++) begin
          if (!home_out[tclass][number]) begin
            home_out[tclass][number] = 1'b1;
            home_gen[tclass][number] = (home_gen[tclass][number] + 1) % 16;
            home_asked[tclass] = 1'b0;
            home_gives++;
            send_to_device(home, MSG_PERMIT_GIVE, tclass, 0, -1, number * 16 + home_gen[tclass][number]);
            break;
          end
        end
      end
    end
  endtask

  // Peer sources ask the device for permits and return them with their number and generation
  task automatic step_peer_sources();
    if (home != OWN) return;
    for (int peer = 0; peer < PEERS; peer++) begin
      if (peer == OWN) continue;
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        if (!cfg.lossless[tclass]) continue;
        if (peer_release[peer][tclass].size() != 0 && peer_release[peer][tclass][0] <= cycle) begin
          int tag;
          void'(peer_release[peer][tclass].pop_front());
          tag = peer_tags[peer][tclass].pop_front();
          peer_held[peer][tclass]--;
          frees_in_flight[tclass]++;
          send_to_device(peer, MSG_PERMIT_FREE, tclass, 0, -1, tag);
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
    int      id;
    packet_t item;
    if (reporting.size() == 0 || draw(100) >= done_percent) return;
    index = draw(reporting.size());
    id    = reporting[index];
    item  = packets[id];
    if (item.own_member && item.done_sent == item.members - 1) begin
      report_t report;
      report.source     = OWN;
      report.tclass     = item.tclass;
      report.packet_seq = item.packet_seq;
      report.packet     = id;
      own_reports.push_back(report);
    end else begin
      send_to_device(member_of(item.done_sent), MSG_MC_DONE, item.tclass, item.packet_seq, id);
    end
    item.done_sent++;
    packets[id] = item;
    if (item.done_sent == item.members) reporting.delete(index);
  endtask

  // Dispatcher: a waiting packet of a class binds a permit when one is available, and its last
  // cell leaves at once or later. The next packet of a class binds only after the last cell of
  // the one before. The available bits reflect a bind one cycle after the bind.
  task automatic step_dispatcher();
    permit.bind_valid <= 1'b0;
    permit.last_valid <= 1'b0;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) permit.wanted[tclass] <= waiting_packets[tclass] > 0;

    // Send one last cell that is due
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      if (last_owed[tclass] >= 0 && last_due[tclass] <= cycle) begin
        int id;
        id = last_owed[tclass];
        permit.last_valid <= 1'b1;
        permit.last_class <= CLASS_W'(tclass);
        last_cycle[tclass] = cycle;
        last_owed[tclass] = -1;
        if (packets.exists(id)) begin
          packets[id].last_sent = 1'b1;
          note_progress(id);
        end
        break;
      end
    end

    // Bind a packet whose first cell was dropped, as the send limit does
    if (forced_bind >= 0) begin
      permit.bind_valid      <= 1'b1;
      permit.bind_class      <= CLASS_W'(forced_bind);
      permit.bind_packet_seq <= '0;
      permit.bind_members    <= '0;
      permit.bind_adapters   <= '0;
      forced_bind = -1;
      return;
    end

    if (!cfg.mc_permit_enable || draw(100) >= bind_percent) return;
    for (int offset = 0; offset < NUM_CLASSES; offset++) begin
      int      tclass;
      int      id;
      packet_t item;
      logic [NUM_ADAPTERS-1:0] adapters;
      tclass = (int'(cycle) + offset) % NUM_CLASSES;
      if (!cfg.lossless[tclass] || waiting_packets[tclass] == 0 || !permit.available[tclass]
          || cycle - last_bind[tclass] < 2 || last_owed[tclass] >= 0) begin
        continue;
      end
      item.tclass       = tclass;
      item.packet_seq   = next_seq;
      item.members      = members_min + draw(members_max - members_min + 1);
      item.done_sent    = 0;
      item.done_arrived = 0;
      item.own_member   = item.members > 0 && draw(100) < own_member_percent;
      item.last_sent    = 1'b0;
      item.counted      = 1'b0;
      adapters = '0;
      for (int k = 0; k < item.members; k++) begin
        if (item.own_member && k == item.members - 1) adapters[OWN] = 1'b1;
        else adapters[member_of(k)] = 1'b1;
      end
      next_seq = (next_seq + 1 + draw(40)) % 65536;
      id = next_packet++;
      waiting_packets[tclass]--;
      last_bind[tclass] = cycle;
      packets_bound++;
      permit.bind_valid      <= 1'b1;
      permit.bind_class      <= CLASS_W'(tclass);
      permit.bind_packet_seq <= SEQ_W'(item.packet_seq);
      permit.bind_members    <= (ADAPTER_W + 1)'(item.members);
      permit.bind_adapters   <= adapters;
      if (item.members == 0) begin
        completed_unfreed[tclass]++;
      end else begin
        packets[id] = item;
        reporting.push_back(id);
        last_owed[tclass] = id;
        last_due[tclass]  = cycle + draw(last_delay_max + 1);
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
      if (packets.exists(report.packet)) begin
        packets[report.packet].done_arrived++;
        note_progress(report.packet);
      end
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
      report.packet     = -1;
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
      permit.last_valid <= 1'b0;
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

  // Configuration, with every permit time off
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
    members_min          = 0;
    members_max          = 6;
    own_member_percent   = 30;
    bind_percent         = 50;
    done_percent         = 20;
    report_percent       = 10;
    last_delay_max       = 30;
    permit.pending       = '0;
    flush_bus.flush      = '0;
    reset_bus.request    = 1'b0;
    reset_bus.adapter    = '0;
  endtask

  task automatic apply_permit_config();
    cfg.mc_permit_home = ADAPTER_W'(home);
    cfg.mc_permit_pool = PERMIT_POOL_W'(pool);
  endtask

  // Reset the unit for some edges and start the run
  task automatic restart(int edges = 4);
    apply_permit_config();
    cfg.run = 1'b0;
    rst_n   = 1'b0;
    repeat (edges) @(posedge clk);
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
      if (last_owed[tclass] >= 0) waiting++;
      for (int peer = 0; peer < PEERS; peer++) waiting += peer_release[peer][tclass].size();
    end
    return waiting == 0 && reporting.size() == 0 && toward_device.size() == 0 && toward_peers.size() == 0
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
    return $countones(u_dut.u_source.held_active[tclass]);
  endfunction

  // Check that every permit is back where it belongs
  task automatic check_conserved(string name);
    int lost;
    lost = 0;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      int expected;
      int seen;
      expected = (cfg.lossless[tclass] || home == OWN) ? pool : 0;
      if (home == OWN) seen = int'(status.free[tclass]) + device_permits(tclass);
      else seen = (cfg.lossless[tclass] ? home_free(tclass) : 0) + device_permits(tclass);
      if (seen != expected) begin
        $display("  class %0d: %0d permits accounted for, pool %0d", tclass, seen, expected);
        lost++;
      end
      if (device_permits(tclass) != $countones(u_dut.u_source.held_unbound[tclass])) begin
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

  // Wait for a condition with a limit
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // The device as a source with a peer home, with done reports of other sources beside it
  task automatic test_source(string name, int packets_offered, int pool_size, int ready_percent);
    $display("test %s", name);
    default_config();
    pool              = pool_size;
    out_ready_percent = ready_percent;
    restart();
    reports_to_send = packets_offered / 2;
    for (int count = 0; count < packets_offered; count++) begin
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
  task automatic test_home(string name, int packets_offered, int pool_size, int ask_permille);
    int gives_total;
    $display("test %s", name);
    default_config();
    home              = OWN;
    pool              = pool_size;
    peers_ask         = 1'b1;
    peer_ask_permille = ask_permille;
    restart();
    for (int count = 0; count < packets_offered; count++) begin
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

    // Give that nobody asked for goes back to the home with its number and generation
    home_out[5][1] = 1'b1;
    home_gen[5][1] = 7;
    returns_allowed[5]++;
    send_to_device(home, MSG_PERMIT_GIVE, 5, 0, -1, 1 * 16 + 7);
    expected++;
    settle("unmatched", 10_000);
    check(unmatched_events == expected, $sformatf("unmatched: %0d counted, %0d expected", unmatched_events, expected));
    check(returns_allowed[5] == 0, "unmatched: an unasked give was not returned");
    check_conserved("unmatched");

    // Free of a permit that is not out, and an ask for a lossy class, at the home
    home = OWN;
    restart();
    send_to_device(2, MSG_PERMIT_FREE, 1, 0, -1);
    send_to_device(2, MSG_PERMIT_ASK, 0, 0, -1);
    settle("unmatched at the home", 10_000);
    check(unmatched_events == 2, $sformatf("unmatched at the home: %0d counted, 2 expected", unmatched_events));
    check(int'(status.free[1]) == pool, "unmatched at the home: a free raised the pool");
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

  // Reset of some edges in mid traffic, then a clean run
  task automatic test_reset_traffic(int edges);
    string name;
    name = $sformatf("reset of %0d edges under traffic", edges);
    $display("test %s", name);
    default_config();
    restart();
    reports_to_send = 200;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) if (cfg.lossless[tclass]) waiting_packets[tclass] = 50;
    repeat (3000 + draw(2000)) @(posedge clk);
    restart(edges);
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) if (cfg.lossless[tclass]) waiting_packets[tclass] = 20;
    reports_to_send = 40;
    settle(name, 200_000);
    check(packets_freed == packets_bound && packets_bound == 20 * $countones(cfg.lossless),
          $sformatf("%s: %0d bound, %0d freed", name, packets_bound, packets_freed));
    check(unmatched_events == 0, $sformatf("%s: %0d unmatched", name, unmatched_events));
    check_conserved(name);
    check_errors(name);
  endtask

  // Bind one packet of class 1 with members 0 to count-1 of member_of and wait for its last cell
  int bound_seq;

  task automatic bind_one(int count, string name);
    members_min        = count;
    members_max        = count;
    own_member_percent = 0;
    done_percent       = 0;
    last_delay_max     = 0;
    waiting_packets[1] = 1;
    while ((packets_bound == 0 || last_owed[1] >= 0) && cycle < WATCHDOG_CYCLES - 10) @(posedge clk);
    foreach (packets[id]) bound_seq = packets[id].packet_seq;
    $display("  %s: packet %0d bound with %0d members", name, bound_seq, count);
  endtask

  // A packet whose done reports are lost frees its permit a lease after its last cell, and a
  // report that comes after that is unmatched
  task automatic test_lease();
    longint delta;
    $display("test lease of a bound permit");
    default_config();
    pool              = 1;
    out_ready_percent = 100;
    latency_spread    = 0;
    cfg.mcp_lease     = 16'd2;
    restart();
    early_allowed[1] = 1;
    bind_one(3, "lease");
    frees_out = 0;
    free_out_cycle = -1;
    wait_cycles(4 * 256);
    delta = free_out_cycle - last_cycle[1];
    $display("  free %0d cycles after the last cell, %0d expired", delta, expired_events);
    check(frees_out == 1 && delta >= 2 * 256 && delta <= 3 * 256 + 8,
          $sformatf("lease: %0d frees, the first %0d cycles after the last cell", frees_out, delta));
    check(expired_events == 1, $sformatf("lease: %0d expired, 1 expected", expired_events));

    // A late report changes nothing
    send_to_device(member_of(0), MSG_MC_DONE, 1, bound_seq, -1);
    reporting.delete();
    settle("lease", 10_000);
    check(unmatched_events == 1, $sformatf("lease: %0d unmatched, 1 expected", unmatched_events));
    check(frees_out == 1, "lease: a late report freed again");
    check_conserved("lease");
    check_errors("lease");
  endtask

  // An unbound permit goes back at the end of its unbound hold, and one with a packet started on
  // it is kept, then cut at the end of its send limit
  logic [NUM_CLASSES-1:0] cut_seen;
  longint                 cut_cycle;

  always @(posedge clk) begin
    if (rst_n && permit.cut[1] && cut_cycle < 0) cut_cycle <= cycle;
    if (rst_n) cut_seen <= cut_seen | permit.cut;
  end

  task automatic test_unbound_hold();
    longint delta;
    $display("test unbound hold and send limit");
    default_config();
    pool                 = 1;
    out_ready_percent    = 100;
    latency_spread       = 0;
    cfg.mcp_unbound_hold = 8'd1;
    cfg.mcp_send_limit   = 8'd1;
    restart();

    // Wanted but never bound
    bind_percent       = 0;
    early_allowed[1]   = 1000;
    waiting_packets[1] = 1;
    wait_cycles(3 * 256);
    delta = free_out_cycle - give_in_cycle;
    $display("  unbound permit returned %0d cycles after its give, %0d expired", delta, expired_events);
    check(free_out_cycle > 0 && delta >= 256 && delta <= 2 * 256 + 8,
          $sformatf("unbound hold: returned %0d cycles after the give", delta));
    check(expired_events >= 1, "unbound hold: no expiry counted");
    check(cut_seen == '0, "unbound hold: a cut without a started packet");

    // A packet started on the permit keeps it past the hold, and the send limit cuts it
    waiting_packets[1] = 0;
    wait_cycles(3 * 256);
    settle("unbound hold", 20_000);
    expired_events = 0;
    give_in_cycle  = -1;
    frees_out      = 0;
    cut_cycle      = -1;
    waiting_packets[1] = 1;
    while (give_in_cycle < 0) @(posedge clk);
    permit.pending[1] = 1'b1;
    waiting_packets[1] = 0;
    wait_cycles(5 * 256);
    delta = cut_cycle - give_in_cycle;
    $display("  cut %0d cycles after the give, %0d frees meanwhile", delta, frees_out);
    check(frees_out == 0, "send limit: a permit with a started packet was returned");
    check(cut_cycle > 0 && delta >= 2 * 256 && delta <= 4 * 256 + 8,
          $sformatf("send limit: cut %0d cycles after the give", delta));

    // The cut first cell binds with no members and the permit goes back at once
    forced_bind = 1;
    @(posedge clk);
    permit.pending[1] = 1'b0;
    settle("send limit", 10_000);
    check(frees_out == 1 && !permit.cut[1], "send limit: the cut packet did not return its permit");
    check(cut_events == 1 && expired_events == 0,
          $sformatf("send limit: %0d cuts and %0d expiries counted", cut_events, expired_events));
    check_conserved("send limit");
    check_errors("unbound hold");
  endtask

  // Give the device's home one ask from a peer
  task automatic peer_asks(int peer, int tclass);
    peer_asking[peer][tclass] = 1'b1;
    send_to_device(peer, MSG_PERMIT_ASK, tclass, 0, -1);
  endtask

  // A permit whose FREE is lost comes back at the end of the home lease, and the late FREE is
  // unmatched
  task automatic test_take_back();
    longint give_cycle;
    longint back_cycle;
    int     lost_tag;
    $display("test take-back at the home");
    default_config();
    home                = OWN;
    pool                = 1;
    cfg.lossless        = 8'h02;
    cfg.mcp_home_lease  = 16'd3;
    out_ready_percent   = 100;
    restart();
    peer_asks(2, 1);
    while (gives_seen == 0) @(posedge clk);
    give_cycle = give_out_cycle;
    lost_tag   = peer_tags[2][1][0];
    peer_release[2][1].delete();
    peer_tags[2][1].delete();
    back_cycle = -1;
    while (back_cycle < 0 && cycle - give_cycle < 6 * 256) begin
      @(posedge clk);
      if (status.free[1] == 4'd1) back_cycle = cycle;
    end
    $display("  taken back %0d cycles after the give", back_cycle - give_cycle);
    check(back_cycle > 0 && back_cycle - give_cycle >= 3 * 256 - 8 && back_cycle - give_cycle <= 4 * 256 + 8,
          $sformatf("take-back: %0d cycles after the give", back_cycle - give_cycle));
    wait_cycles(300);
    check(taken_back_events == 1, $sformatf("take-back: %0d counted, 1 expected", taken_back_events));

    // The permit goes round again, and the late free of the first give does nothing
    peer_held[2][1] = 0;
    peer_asks(3, 1);
    while (gives_seen < 2) @(posedge clk);
    send_to_device(2, MSG_PERMIT_FREE, 1, 0, -1, lost_tag);
    settle("take-back", 20_000);
    check(unmatched_events == 1, $sformatf("take-back: %0d unmatched, 1 expected", unmatched_events));
    check_conserved("take-back");
    check_errors("take-back");
  endtask

  // A repeated, stale or foreign FREE is unmatched and leaves the free count alone
  int last_give_tag;

  task automatic test_idempotent_free();
    int tag;
    $display("test repeated and stale frees");
    default_config();
    home              = OWN;
    pool              = 2;
    cfg.lossless      = 8'h02;
    out_ready_percent = 100;
    peer_hold_max     = 10;
    restart();
    peer_asks(2, 1);
    while (gives_seen == 0) @(posedge clk);
    tag = peer_tags[2][1][0];
    settle("repeated free", 10_000);
    check(int'(status.free[1]) == 2, "repeated free: the first free did not return the permit");
    send_to_device(2, MSG_PERMIT_FREE, 1, 0, -1, tag);
    send_to_device(2, MSG_PERMIT_FREE, 1, 0, -1, (tag & 8'hf0) | ((tag + 1) & 8'h0f));
    send_to_device(4, MSG_PERMIT_FREE, 1, 0, -1, tag);
    send_to_device(2, MSG_PERMIT_FREE, 1, 0, -1, 5 * 16 + 1);
    settle("repeated free", 10_000);
    frees_in_flight[1] = 0;
    check(unmatched_events == 4, $sformatf("repeated free: %0d unmatched, 4 expected", unmatched_events));
    check(int'(status.free[1]) == 2, "repeated free: the free count moved");
    check_conserved("repeated free");
    check_errors("repeated free");
  endtask

  // Pulse a peer reset as the handshake unit does
  task automatic peer_reset(int adapter);
    reset_bus.adapter <= ADAPTER_W'(adapter);
    reset_bus.request <= 1'b1;
    repeat (3) @(posedge clk);
    reset_bus.request <= 1'b0;
  endtask

  // A peer reset or flush of a member clears what it owes, and a peer reset of a source makes
  // the home take its permits back a lease later
  task automatic test_reset_release();
    longint reset_cycle;
    longint back_cycle;
    $display("test release at peer reset and flush");
    default_config();
    pool              = 1;
    out_ready_percent = 100;
    restart();
    early_allowed[1] = 2;
    bind_one(2, "member reset");
    wait_cycles(300);
    check(frees_out == 0, "member reset: freed before any report");
    peer_reset(member_of(0));
    send_to_device(member_of(1), MSG_MC_DONE, 1, bound_seq, -1);
    wait_cycles(300);
    check(frees_out == 1, $sformatf("member reset: %0d frees after the reset and the other report", frees_out));
    reporting.delete();
    settle("member reset", 10_000);

    // The flush of a member
    packets.delete();
    packets_bound = 0;
    frees_out     = 0;
    bind_one(2, "member flush");
    wait_cycles(100);
    flush_bus.flush[member_of(1)] = 1'b1;
    send_to_device(member_of(0), MSG_MC_DONE, 1, bound_seq, -1);
    wait_cycles(300);
    flush_bus.flush = '0;
    check(frees_out == 1, $sformatf("member flush: %0d frees", frees_out));
    reporting.delete();
    settle("member flush", 10_000);
    check(unmatched_events == 0, $sformatf("member reset: %0d unmatched", unmatched_events));
    check_conserved("member reset");

    // A source reset at the home
    default_config();
    home              = OWN;
    pool              = 1;
    cfg.lossless      = 8'h02;
    cfg.mcp_lease     = 16'd2;
    out_ready_percent = 100;
    restart();
    peer_asks(3, 1);
    while (gives_seen == 0) @(posedge clk);
    peer_release[3][1].delete();
    peer_tags[3][1].delete();
    wait_cycles(2000);
    check(int'(status.free[1]) == 0, "source reset: the permit came back without a lease");
    reset_cycle = cycle;
    peer_reset(3);
    back_cycle = -1;
    while (back_cycle < 0 && cycle - reset_cycle < 5 * 256) begin
      @(posedge clk);
      if (status.free[1] == 4'd1) back_cycle = cycle;
    end
    $display("  source reset: permit back %0d cycles after the reset", back_cycle - reset_cycle);
    check(back_cycle > 0 && back_cycle - reset_cycle >= 2 * 256 && back_cycle - reset_cycle <= 3 * 256 + 8,
          $sformatf("source reset: permit back %0d cycles after the reset", back_cycle - reset_cycle));
    wait_cycles(300);
    check(taken_back_events == 1, $sformatf("source reset: %0d taken back, 1 expected", taken_back_events));
    peer_held[3][1] = 0;
    settle("source reset", 10_000);
    check_conserved("source reset");
    check_errors("reset release");
  endtask

  // The home gives nothing for a home lease after reset, unless told the fabric started together
  task automatic test_reset_wait();
    longint start;
    $display("test reset wait of the home");
    default_config();
    home               = OWN;
    pool               = 1;
    cfg.lossless       = 8'h02;
    cfg.mcp_home_lease = 16'd4;
    out_ready_percent  = 100;
    peer_hold_max      = 10;
    restart();
    start = cycle;
    check(status.reset_wait, "reset wait: not shown after reset");
    peer_asks(2, 1);
    while (give_out_cycle < 0 && cycle - start < 8 * 256) @(posedge clk);
    $display("  first give %0d cycles after reset", give_out_cycle - start);
    check(give_out_cycle - start >= 4 * 256 && give_out_cycle - start <= 5 * 256 + 16,
          $sformatf("reset wait: first give %0d cycles after reset", give_out_cycle - start));
    check(!status.reset_wait, "reset wait: still shown after the wait");
    settle("reset wait", 10_000);

    cfg.mc_permit_no_wait = 1'b1;
    restart();
    start = cycle;
    peer_asks(2, 1);
    while (give_out_cycle < 0 && cycle - start < 8 * 256) @(posedge clk);
    check(give_out_cycle - start < 200, $sformatf("no reset wait: first give %0d cycles after reset",
                                                  give_out_cycle - start));
    settle("no reset wait", 10_000);
    check_conserved("reset wait");
    check_errors("reset wait");
  endtask

  // The home passes over a source that its flush holds, and serves it once the flush ends
  task automatic test_flush_home();
    $display("test flushed source at the home");
    default_config();
    home              = OWN;
    pool              = 1;
    cfg.lossless      = 8'h02;
    out_ready_percent = 100;
    peer_hold_max     = 10;
    restart();
    flush_bus.flush[2] = 1'b1;
    peer_asks(2, 1);
    wait_cycles(1000);
    check(gives_seen == 0, "flush: a flushed source got a permit");
    flush_bus.flush = '0;
    settle("flush", 10_000);
    check(gives_seen == 1, $sformatf("flush: %0d gives after the flush ended", gives_seen));
    check_conserved("flush");
    check_errors("flush");
  endtask

  // Count events in the cycles right after a reset ends
  int after_reset;
  int early_events;
  bit watch_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      after_reset <= 0;
    end else if (watch_reset && after_reset < 32) begin
      after_reset <= after_reset + 1;
      if (events != '0) begin
        early_events <= early_events + 1;
        $display("[tb_mcp] cycle %0d event %b %0d cycles after reset", cycle, events, after_reset);
      end
    end
  end

  // A reset in mid traffic leaves every event low in the cycles after it, and a run from there
  // completes
  task automatic test_reset_events();
    $display("test events right after a reset");
    default_config();
    cfg.mcp_unbound_hold = 8'd1;
    cfg.mcp_lease        = 16'd2;
    restart();
    reports_to_send = 100;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) if (cfg.lossless[tclass]) waiting_packets[tclass] = 40;
    repeat (1500 + draw(1000)) @(posedge clk);
    $display("  reset at cycle %0d with %0d packets bound", cycle, packets_bound);

    // Reset without traffic after it
    cfg.run <= 1'b0;
    rst_n   <= 1'b0;
    repeat (4) @(posedge clk);
    clear_model();
    early_events = 0;
    watch_reset  = 1'b1;
    rst_n <= 1'b1;
    repeat (40) @(posedge clk);
    watch_reset = 1'b0;
    check(after_reset == 32 && early_events == 0,
          $sformatf("reset events: %0d events in the %0d cycles after reset", early_events, after_reset));

    // Run from the reset state
    cfg.run <= 1'b1;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) if (cfg.lossless[tclass]) waiting_packets[tclass] = 10;
    settle("reset events", 200_000);
    check(packets_freed == packets_bound && packets_bound == 10 * $countones(cfg.lossless),
          $sformatf("reset events: %0d bound, %0d freed", packets_bound, packets_freed));
    check(unmatched_events == 0, $sformatf("reset events: %0d unmatched", unmatched_events));
    check_conserved("reset events");
    check_errors("reset events");
  endtask

  // A permit held unbound counts as held by the device until the end of its unbound hold, and
  // is back at the home after that
  task automatic test_held_unbound();
    $display("test permit held unbound");
    default_config();
    pool                 = 1;
    out_ready_percent    = 100;
    latency_spread       = 0;
    cfg.mcp_unbound_hold = 8'd4;
    restart();

    // Want a permit and never bind it
    bind_percent       = 0;
    early_allowed[1]   = 1000;
    waiting_packets[1] = 1;
    while (give_in_cycle < 0 && cycle < WATCHDOG_CYCLES - 10) @(posedge clk);
    wait_cycles(50);
    $display("  give in at cycle %0d, device holds %0d, home has %0d free", give_in_cycle, device_permits(1),
             home_free(1));
    check(give_in_cycle > 0 && device_permits(1) == 1 && home_free(1) == 0,
          $sformatf("held unbound: device holds %0d, home has %0d free", device_permits(1), home_free(1)));
    check($countones(u_dut.u_source.held_unbound[1]) == 1 && permit.available[1],
          "held unbound: the permit is not offered for a bind");

    // Let the hold end and the permit go home
    waiting_packets[1] = 0;
    wait_cycles(6 * 256);
    settle("held unbound", 20_000);
    check(device_permits(1) == 0 && home_free(1) == 1 && expired_events >= 1,
          $sformatf("held unbound: device holds %0d, home has %0d free, %0d expired after the hold",
                    device_permits(1), home_free(1), expired_events));
    check_conserved("held unbound");
    check_errors("held unbound");
  endtask

  initial begin
    passed    = 0;
    failed    = 0;
    seed      = 1;
    cut_seen  = '0;
    cut_cycle = -1;
    forced_bind = -1;
    watch_reset = 1'b0;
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
    test_reset_traffic(4);
    test_reset_traffic(1);
    test_lease();
    test_unbound_hold();
    test_take_back();
    test_idempotent_free();
    test_reset_release();
    test_reset_wait();
    test_flush_home();
    test_reset_events();
    test_held_unbound();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

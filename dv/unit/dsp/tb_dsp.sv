// Dispatcher and sprayer unit testbench

module tb_dsp;
  import bvx_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned OWN_ADAPTER = 5;
  localparam int unsigned CELL = 256;
  localparam int unsigned STREAM_LIMIT = 6;
  localparam int unsigned HELD_SERVICES = 16;

  logic    clk;
  logic    rst_n;
  config_t cfg;
  dsp_events_t events;
  logic [NUM_MCQS-1:0] mc_pause;

  bvx_token_if token (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_service_if service (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_service_done_if service_done (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_icell_if icell (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_msg_if status_in (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_msg_if grant_in (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_reach_if reach (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_link_tx_if link_tx[NUM_LINKS] (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_table_if #(
    .ADDR_W(MCGROUP_W),
    .DATA_W(NUM_ADAPTERS)
  ) mc_adapter_table (
    .clk(clk),
    .rst_n(rst_n)
  );

  bvx_flush_if flush (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_peer_reset_if peer_reset (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_msg_if permit_in (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_permit_if permit (
    .clk(clk),
    .rst_n(rst_n)
  );

  bvx_dsp u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .mc_pause(mc_pause),
    .token(token),
    .service(service),
    .service_done(service_done),
    .cells(icell),
    .status_in(status_in),
    .grant_in(grant_in),
    .reach(reach),
    .link_tx(link_tx),
    .mc_adapter_table(mc_adapter_table),
    .flush(flush),
    .peer_reset(peer_reset),
    .permit_in(permit_in),
    .permit(permit),
    .events(events)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Link side, flattened so that tasks can index it
  // ---------------------------------------------------------------------------

  logic [NUM_LINKS-1:0] link_cell_ready;
  logic [NUM_LINKS-1:0] link_cell_valid;
  logic [NUM_LINKS-1:0] link_msg_ready;
  logic [NUM_LINKS-1:0] link_msg_valid;
  cell_header_t         link_header[NUM_LINKS];
  logic [SLOT_W-1:0]    link_data[NUM_LINKS];
  peer_message_t        link_message[NUM_LINKS];

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign link_tx[link].cell_ready = link_cell_ready[link];
    assign link_tx[link].msg_ready = link_msg_ready[link];
    assign link_cell_valid[link] = link_tx[link].cell_valid;
    assign link_msg_valid[link] = link_tx[link].msg_valid;
    assign link_header[link] = link_tx[link].header;
    assign link_data[link] = link_tx[link].data;
    assign link_message[link] = link_tx[link].message;
  end

  // ---------------------------------------------------------------------------
  // Multicast group table, answering one cycle after a read
  // ---------------------------------------------------------------------------

  logic [NUM_ADAPTERS-1:0] group_table[int];

  function automatic logic [NUM_ADAPTERS-1:0] group_adapters(int group);
    return group_table.exists(group) ? group_table[group] : '0;
  endfunction

  function automatic bit permit_class(int tclass);
    return cfg.mc_permit_enable && cfg.lossless[tclass];
  endfunction

  function automatic int count_members(logic [NUM_ADAPTERS-1:0] adapters);
    int count;
    count = 0;
    foreach (adapters[adapter]) if (adapters[adapter]) count++;
    return count;
  endfunction

  always @(posedge clk) begin
    if (mc_adapter_table.read) mc_adapter_table.data <= group_adapters(int'(mc_adapter_table.address));
    else mc_adapter_table.data <= NUM_ADAPTERS'({$urandom(), $urandom(), $urandom(), $urandom()});
  end

  // ---------------------------------------------------------------------------
  // Models of credit accounting and the buffer manager
  // ---------------------------------------------------------------------------

  typedef struct {
    int bytes;
    int id;
  } packet_t;

  typedef struct {
    int queue;
    int budget;
    int max_packets;
  } request_t;

  typedef struct {
    ingress_cell_t     info;
    logic [SLOT_W-1:0] data;
    int                done_queue;
    int                done_bytes;
    int                done_cells;
    int                done_packets;
    bit                doomed;
  } stream_cell_t;

  typedef struct {
    int queue;
    int bytes;
    int cells;
    int packets;
    int due_cycle;
  } done_t;

  typedef struct {
    int queue;
    int due_cycle;
  } push_t;

  packet_t      queue_packets[int][$];
  request_t     engine_waiting[$];
  request_t     engine_active;
  bit           engine_busy;
  int           engine_budget;
  int           engine_bytes;
  int           engine_cells;
  int           engine_packets;
  int           token_delay_min;
  int           token_delay_max;
  bit           token_away[int];
  longint       token_budget[int];
  int           active_queues[$];
  push_t        pushes[$];
  done_t        dones[$];
  stream_cell_t stream[$];
  stream_cell_t expected[$];
  int           next_packet_id;
  bit           refill_packets;
  bit           dones_held;
  int           packet_min;
  int           initial_packets;
  int           packet_max;
  int           budget_min;
  int           budget_max;

  // Link and message model
  int           unicast_seq[NUM_ADAPTERS];
  int           multicast_seq;
  int           open_packet_seq;
  longint       link_bytes[NUM_LINKS];
  longint       class_bytes[NUM_CLASSES];
  longint       unicast_bytes;
  longint       multicast_bytes;
  int           cells_out;
  int           cells_in;
  int           stall_cycles;
  int           request_queues[$];
  int           request_limits[$];
  int           queue_cells[int];
  int           messages_sent;
  int           messages_seen;
  int           grants_seen;
  int           permits_seen;
  int           permit_peer;
  int           message_events;

  // Cell and packet events against what the links carried, over one test
  int           cells_total;
  int           packets_total;
  int           cell_events;
  int           packet_events;
  int           cells_at_start;
  int           packets_at_start;
  int           cell_events_at_start;
  int           packet_events_at_start;
  bit           events_checked;
  int           drops_expected;
  int           drop_events;
  bit           message_pending[int];
  int           message_peer[int];
  bit           message_grant[int];
  bit           closed_watch;
  int           closed_grants;
  int           next_message_id;

  // Stimulus controls
  int           service_ready_percent;
  int           icell_valid_percent;
  int           link_ready_percent;
  int           message_percent;
  int           permit_percent;
  bit           links_flap;
  bit           messages_may_drop;
  logic [NUM_LINKS-1:0] base_usable;
  logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] base_adapters;

  // Permit unit model: unbound permits per class, given after a delay while the class wants one
  typedef struct {
    int tclass;
    int packet_seq;
    int members;
  } bind_t;

  bind_t        binds_expected[$];
  int           permits_free[NUM_CLASSES];
  int           permit_due[NUM_CLASSES];
  int           permits_given;
  int           binds_seen;
  int           permit_packets[NUM_CLASSES];
  int           permit_delay_max;
  bit           permit_model_on;
  bit           permit_withheld;

  // Flush and peer reset
  int           flush_target;
  int           flushed_cells;
  int           flush_events;
  int           restarts_applied;

  int           cycle;
  int           failures;
  int           checks;
  int           tests_passed;
  int           tests_failed;

  task automatic fail(string text);
    failures++;
    $display("[%0d] FAIL %s", cycle, text);
  endtask

  task automatic check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endtask

  function automatic int port_adapter(int port);
    return (port * 7 + 3) % NUM_ADAPTERS;
  endfunction

  function automatic logic [NUM_ADAPTERS-1:0] reachable_of(logic [NUM_LINKS-1:0] usable,
                                                          logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] adapters);
    logic [NUM_ADAPTERS-1:0] reached;
    reached = '0;
    for (int link = 0; link < NUM_LINKS; link++) if (usable[link]) reached |= adapters[link];
    return reached;
  endfunction

  function automatic bit unicast_queue(int queue);
    return queue < NUM_VOQS;
  endfunction

  function automatic int wire_bytes(int length);
    return ((length + 15) / 16 + 2) * 16;
  endfunction

  function automatic logic [SLOT_W-1:0] payload_mask(int length);
    return (SLOT_W'(1) << (8 * length)) - 1'b1;
  endfunction

  function automatic logic [SLOT_W-1:0] cell_pattern(int id, int index);
    logic [SLOT_W-1:0] data;
    for (int word = 0; word < SLOT_W / 64; word++) begin
      data[64*word+:64] = {16'(id), 16'(index), 16'(word), 16'ha5c3};
    end
    return data;
  endfunction

  task automatic add_packet(int queue);
    queue_packets[queue].push_back('{bytes: $urandom_range(packet_min, packet_max), id: next_packet_id});
    next_packet_id++;
  endtask

  // Take a request into the buffer manager model, which holds four behind the active one
  task automatic accept_request(request_t request);
    check(token_away[request.queue], $sformatf("service for queue %0d without its token", request.queue));
    engine_waiting.push_back(request);
  endtask

  // Queue the cells of one packet of the active service
  task automatic start_packet();
    packet_t packet;
    int cell_count;
    stream_cell_t entry;
    packet = queue_packets[engine_active.queue].pop_front();
    cell_count = (packet.bytes + CELL - 1) / CELL;
    for (int index = 0; index < cell_count; index++) begin
      entry.info = '0;
      entry.info.queue_id = IQUEUE_W'(engine_active.queue);
      entry.info.packet_bytes = PKT_LEN_W'(packet.bytes);
      entry.info.cell_index = CELL_INDEX_W'(index);
      entry.info.first = (index == 0);
      entry.info.last = (index == cell_count - 1);
      entry.info.length = CELL_LEN_W'((index == cell_count - 1) ? packet.bytes - CELL * index : CELL);
      entry.info.multicast = !unicast_queue(engine_active.queue);
      entry.info.tclass = CLASS_W'(engine_active.queue);
      if (unicast_queue(engine_active.queue)) begin
        entry.info.dst_port = FPORT_W'(engine_active.queue >> CLASS_W);
        entry.info.dst_adapter = ADAPTER_W'(port_adapter(engine_active.queue >> CLASS_W));
        entry.info.dst_lane = LANE_W'((engine_active.queue >> CLASS_W) % NUM_LANES);
      end else begin
        entry.info.mc_group = MCGROUP_W'(100 + engine_active.queue % NUM_MCQS);
      end
      entry.data = cell_pattern(packet.id, index);
      entry.done_queue = -1;
      stream.push_back(entry);
    end
    engine_budget -= packet.bytes;
    engine_bytes += packet.bytes;
    engine_cells += cell_count;
    engine_packets++;
    if (refill_packets) add_packet(engine_active.queue);
  endtask

  // Serve the active request one packet at a time while the cell stream has room. A service with no
  // packet bound ends at a packet boundary, after at least one packet, once another request waits.
  // A multicast service starts no packet while its class is paused.
  task automatic engine_step();
    repeat (2) begin
      bit more;
      if (!engine_busy && engine_waiting.size() > 0) begin
        engine_active = engine_waiting.pop_front();
        engine_busy = 1'b1;
        engine_budget = engine_active.budget;
        engine_bytes = 0;
        engine_cells = 0;
        engine_packets = 0;
      end
      if (!engine_busy || stream.size() >= STREAM_LIMIT) return;
      more = engine_budget > 0 && queue_packets[engine_active.queue].size() > 0;
      if (!unicast_queue(engine_active.queue)) more &= !mc_pause[engine_active.queue % NUM_MCQS];
      if (engine_active.max_packets == 0) begin
        more &= engine_packets < 255 && (engine_packets == 0 || engine_waiting.size() == 0);
      end else begin
        more &= engine_packets < engine_active.max_packets;
      end
      if (more) begin
        start_packet();
        return;
      end
      if (engine_packets > 0 && stream.size() > 0) begin
        stream[stream.size()-1].done_queue = engine_active.queue;
        stream[stream.size()-1].done_bytes = engine_bytes;
        stream[stream.size()-1].done_cells = engine_cells;
        stream[stream.size()-1].done_packets = engine_packets;
      end else begin
        dones.push_back('{queue: engine_active.queue, bytes: engine_bytes, cells: engine_cells,
                          packets: engine_packets, due_cycle: cycle + 1});
      end
      engine_busy = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks at every edge
  // ---------------------------------------------------------------------------

  // A multicast group that no usable link covers, with links steady
  function automatic bit group_uncovered(int group);
    logic [NUM_ADAPTERS-1:0] required;
    required = group_adapters(group) & cfg.active_adapters;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (base_usable[link] && ((required & ~base_adapters[link]) == '0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Cells of an uncovered group leave the stream with their sequence numbers used
  task automatic skip_doomed();
    while (expected.size() > 0 && expected[0].doomed) begin
      if (expected[0].info.multicast) begin
        if (expected[0].info.first) drops_expected++;
        if (expected[0].info.first && permit_class(int'(expected[0].info.tclass))) begin
          binds_expected.push_back('{tclass: int'(expected[0].info.tclass), packet_seq: multicast_seq, members: 0});
        end
        multicast_seq = (multicast_seq + 1) % 65536;
      end else begin
        unicast_seq[expected[0].info.dst_adapter] = (unicast_seq[expected[0].info.dst_adapter] + 1) % 65536;
        flushed_cells++;
      end
      void'(expected.pop_front());
    end
  endtask

  function automatic int live_expected();
    int count;
    count = 0;
    foreach (expected[index]) if (!expected[index].doomed) count++;
    return count;
  endfunction

  task automatic check_cell(int link);
    stream_cell_t want;
    cell_header_t header;
    int           adapter;
    int           queue;
    skip_doomed();
    header = link_header[link];
    cells_out++;
    cells_total++;
    if (header.last) packets_total++;
    link_bytes[link] += wire_bytes(header.length);
    class_bytes[header.tclass] += header.length;
    if (expected.size() == 0) begin
      fail($sformatf("cell on link %0d with none expected", link));
      return;
    end
    want = expected.pop_front();
    queue = want.info.queue_id;
    if (queue_cells.exists(queue)) queue_cells[queue]++;
    else queue_cells[queue] = 1;
    if (want.info.multicast) multicast_bytes += header.length;
    else unicast_bytes += header.length;

    // Eligibility as driven in this cycle
    if (want.info.multicast) begin
      logic [NUM_ADAPTERS-1:0] required;
      required = group_adapters(int'(want.info.mc_group)) & cfg.active_adapters;
      check(reach.usable[link] && ((required & ~reach.adapters[link]) == '0), $sformatf(
            "multicast cell of group %0d on link %0d that does not cover the group", want.info.mc_group, link));
      check((required & ~peer_reset.open) == '0, $sformatf(
            "multicast cell of group %0d while an adapter of the group is not open", want.info.mc_group));
    end else
      check(reach.usable[link] && reach.adapters[link][want.info.dst_adapter], $sformatf(
            "cell for adapter %0d on link %0d that does not reach it", want.info.dst_adapter, link));
    check(link_cell_ready[link] && !reach.peer_xoff[link], $sformatf("cell on link %0d without room", link));
    if (!want.info.multicast) begin
      check(peer_reset.open[want.info.dst_adapter], $sformatf("cell for adapter %0d while it is not open",
                                                               want.info.dst_adapter));
    end

    // Header fields and payload
    adapter = want.info.dst_adapter;
    check(header.cell_type == (want.info.multicast ? CELL_MULTICAST : CELL_UNICAST), "cell type");
    check(header.src_adapter == ADAPTER_W'(OWN_ADAPTER), "source adapter");
    check(header.tclass == want.info.tclass, "class");
    check(
      header.cell_index == want.info.cell_index && header.first == want.info.first
          && header.last == want.info.last && header.length == want.info.length,
      $sformatf("queue %0d cell index, flags or length", queue));
    if (want.info.multicast) begin
      check(header.mc_group == want.info.mc_group, "multicast group");
      check(int'(header.seq) == multicast_seq, "multicast sequence");
      if (want.info.first) open_packet_seq = multicast_seq;
      if (want.info.first && permit_class(int'(want.info.tclass))) begin
        binds_expected.push_back('{tclass: int'(want.info.tclass), packet_seq: multicast_seq,
                                   members: count_members(group_adapters(int'(want.info.mc_group))
                                                          & cfg.active_adapters)});
      end
      multicast_seq = (multicast_seq + 1) % 65536;
    end else begin
      check(
        header.dst_adapter == want.info.dst_adapter && header.dst_port == want.info.dst_port
            && header.dst_lane == want.info.dst_lane,
        $sformatf("queue %0d destination fields", queue));
      check(int'(header.seq) == unicast_seq[adapter], $sformatf(
            "adapter %0d sequence %0d, expected %0d", adapter, header.seq, unicast_seq[adapter]));
      if (want.info.first) open_packet_seq = unicast_seq[adapter];
      unicast_seq[adapter] = (unicast_seq[adapter] + 1) % 65536;
    end
    check(int'(header.packet_seq) == open_packet_seq, $sformatf("queue %0d packet sequence", queue));
    check(((link_data[link] ^ want.data) & payload_mask(want.info.length)) == '0, $sformatf("queue %0d payload", queue
          ));
  endtask

  task automatic check_message(int link);
    int id;
    messages_seen++;
    id = link_message[link].message.total0;
    check(message_pending.exists(id), $sformatf("message %0d unexpected or repeated", id));
    if (!message_pending.exists(id)) return;
    check(reach.usable[link] && reach.adapters[link][message_peer[id]], $sformatf(
          "message %0d on link %0d that does not reach adapter %0d", id, link, message_peer[id]));
    check(link_message[link].peer == ADAPTER_W'(message_peer[id]), "message peer");
    if (link_message[link].message.msg_type == MSG_GRANT) grants_seen++;
    if (closed_watch && link_message[link].message.msg_type == MSG_GRANT && message_peer[id] % 2 == 1) closed_grants++;
    if (link_message[link].message.msg_type == MSG_PERMIT_GIVE) permits_seen++;
    message_pending.delete(id);
  endtask

  task automatic sample ();
    cycle++;
    if (rst_n) begin
      // Requests taken by the buffer manager model
      if (service.valid && service.ready) begin
        if (!unicast_queue(int'(service.queue_id)) && permit_class(int'(service.queue_id) % NUM_MCQS)) begin
          check(service.max_packets == 8'd1, $sformatf("permit class %0d served for %0d packets",
                                                       int'(service.queue_id) % NUM_MCQS, service.max_packets));
          permit_packets[int'(service.queue_id) % NUM_MCQS]++;
          check(permit_packets[int'(service.queue_id) % NUM_MCQS] == 1, $sformatf(
                "permit class %0d served again before its last packet was bound", int'(service.queue_id) % NUM_MCQS));
        end
        // A request carries the budget of the token that queued it
        begin
          int queue;
          longint expected_budget;
          queue = int'(service.queue_id);
          expected_budget = token_budget.exists(queue) ? token_budget[queue] : -1;
          check(longint'(service.budget) == expected_budget,
                $sformatf("queue %0d served with budget %0d, its token had %0d", queue,
                          service.budget, expected_budget));
        end
        accept_request('{queue: service.queue_id, budget: service.budget, max_packets: service.max_packets});
        request_queues.push_back(service.queue_id);
        request_limits.push_back(service.max_packets);
      end

      // Cells handed to the dispatcher
      if (icell.valid && icell.ready) begin
        stream_cell_t entry;
        entry = stream.pop_front();
        entry.doomed = entry.info.multicast ? group_uncovered(int'(entry.info.mc_group))
                                            : (int'(entry.info.dst_adapter) == flush_target);
        expected.push_back(entry);
        cells_in++;
        if (entry.done_queue >= 0) begin
          dones.push_back('{queue: entry.done_queue, bytes: entry.done_bytes, cells: entry.done_cells,
                          packets: entry.done_packets, due_cycle: cycle + 1});
        end
      end
      if (icell.valid && !icell.ready) stall_cycles++;

      // Cells and messages on links
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (link_cell_valid[link]) check_cell(link);
        if (link_msg_valid[link]) check_message(link);
      end
      if (events.message_out) message_events++;
      if (events.mc_dropped) drop_events++;
      if (events.flush) flush_events++;
      if (cfg.dsp_flush_hold == '0) check(flush.flush == '0, "flush raised with the hold-down at zero");

      // A peer reset applies in the cycle it is first seen, and later cells restart from zero
      if (peer_reset.request && !peer_reset.done) begin
        int adapter;
        int head;
        adapter = int'(peer_reset.adapter);
        restarts_applied++;
        skip_doomed();
        unicast_seq[adapter] = 0;
        head = -1;
        foreach (expected[index]) begin
          if (!expected[index].doomed) begin
            head = index;
            break;
          end
        end
        if (head >= 0 && !expected[head].info.multicast && int'(expected[head].info.dst_adapter) == adapter
            && !expected[head].info.first) begin
          open_packet_seq = 0;
        end
      end
      // Permit binds, in the order the first cells left
      if (permit.bind_valid) begin
        bind_t want;
        int    tclass;
        skip_doomed();
        binds_seen++;
        tclass = int'(permit.bind_class);
        if (binds_expected.size() == 0) begin
          fail($sformatf("permit bind of class %0d with no packet to bind", tclass));
        end else begin
          want = binds_expected.pop_front();
          check(tclass == want.tclass && int'(permit.bind_packet_seq) == want.packet_seq
                && int'(permit.bind_members) == want.members, $sformatf(
                "permit bind class %0d packet %0d members %0d, expected class %0d packet %0d members %0d", tclass,
                permit.bind_packet_seq, permit.bind_members, want.tclass, want.packet_seq, want.members));
        end
        check(permits_free[tclass] > 0, $sformatf("permit bind of class %0d with no permit held", tclass));
        if (permits_free[tclass] > 0) permits_free[tclass]--;
        if (permit_packets[tclass] > 0) permit_packets[tclass]--;
      end
      foreach (permit.wanted[tclass]) begin
        if (permit.wanted[tclass]) begin
          check(permit_class(tclass) && token_away.exists(NUM_VOQS + tclass) && token_away[NUM_VOQS+tclass], $sformatf(
                "permit wanted for class %0d without a waiting lossless multicast token", tclass));
        end
      end
      if (events.cell_out) cell_events++;
      if (events.packet_out) packet_events++;
      if (status_in.valid && status_in.ready) messages_sent++;
      if (grant_in.valid && grant_in.ready) messages_sent++;
      if (permit_in.valid && permit_in.ready) messages_sent++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic new_message(int source);
    peer_message_t message;
    int            peer;
    peer = (source == 2 && permit_peer >= 0) ? permit_peer : $urandom_range(0, NUM_ADAPTERS - 1);
    message = '0;
    message.peer = ADAPTER_W'(peer);
    message.message.msg_type = (source == 2) ? MSG_PERMIT_GIVE : (source == 1) ? MSG_GRANT : MSG_FLOW_STATUS;
    message.message.total0 = TOTAL_W'(next_message_id);
    message_pending[next_message_id] = 1'b1;
    message_peer[next_message_id] = peer;
    message_grant[next_message_id] = (source == 1);
    next_message_id++;
    if (source == 2) begin
      permit_in.valid <= 1'b1;
      permit_in.message <= message;
    end else if (source == 1) begin
      grant_in.valid <= 1'b1;
      grant_in.message <= message;
    end else begin
      status_in.valid <= 1'b1;
      status_in.message <= message;
    end
  endtask

  task automatic drive_done(done_t done);
    service_done.valid <= 1'b1;
    service_done.queue_id <= done.queue[IQUEUE_W-1:0];
    service_done.bytes <= done.bytes[BALANCE_W-1:0];
    service_done.cells <= done.cells[ISLOT_W:0];
    service_done.packets <= done.packets[7:0];
    service_done.empty <= (queue_packets[done.queue].size() == 0);
  endtask

  task automatic drive();
    // Return tokens and push them again while packets wait
    service_done.valid <= 1'b0;
    foreach (dones[index]) begin
      if (!dones_held && dones[index].due_cycle <= cycle) begin
        done_t done;
        done = dones[index];
        drive_done(done);
        token_away[done.queue] = 1'b0;
        if (queue_packets[done.queue].size() > 0) begin
          pushes.push_back('{queue: done.queue, due_cycle: cycle + 1 + $urandom_range(token_delay_min, token_delay_max)});
        end
        dones.delete(index);
        break;
      end
    end
    token.valid <= 1'b0;
    foreach (pushes[index]) begin
      if (pushes[index].due_cycle <= cycle) begin
        int queue;
        queue = pushes[index].queue;
        token.valid <= 1'b1;
        token.queue_id <= IQUEUE_W'(queue);
        token_budget[queue] = unicast_queue(queue) ? $urandom_range(budget_min, budget_max)
                                                   : 2 ** BALANCE_W - 1;
        token.budget <= BALANCE_W'(token_budget[queue]);
        token_away[queue] = 1'b1;
        pushes.delete(index);
        break;
      end
    end

    // Permit unit: one more permit a few cycles after a class asks, at most two held
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      if (!permit_model_on) begin
        permit_due[tclass] = -1;
      end else if (permit_withheld) begin
        permit_due[tclass] = -1;
      end else if (permit_due[tclass] >= 0 && permit_due[tclass] <= cycle) begin
        permits_free[tclass]++;
        permits_given++;
        permit_due[tclass] = -1;
      end else if (permit_due[tclass] < 0 && permit.wanted[tclass] && permits_free[tclass] == 0) begin
        permit_due[tclass] = cycle + $urandom_range(1, permit_delay_max);
      end
      permit.available[tclass] <= !permit_model_on || (permits_free[tclass] > 0);
    end
    permit.cut <= '0;

    // Buffer manager: request intake and cell stream
    service.ready <= ($urandom_range(0, 99) < service_ready_percent) && (engine_waiting.size() < 4);
    engine_step();
    if (!(icell.valid && !icell.ready)) begin
      if (stream.size() > 0 && $urandom_range(0, 99) < icell_valid_percent) begin
        icell.valid <= 1'b1;
        icell.info <= stream[0].info;
        icell.data <= stream[0].data;
      end else begin
        icell.valid <= 1'b0;
      end
    end

    // Links
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_cell_ready[link] <= ($urandom_range(0, 99) < link_ready_percent);
      link_msg_ready[link] <= ($urandom_range(0, 99) < link_ready_percent);
    end
    if (links_flap) begin
      reach.usable <= base_usable & NUM_LINKS'($urandom());
      reach.peer_xoff <= NUM_LINKS'($urandom()) & NUM_LINKS'($urandom());
    end else begin
      reach.usable <= base_usable;
      reach.peer_xoff <= '0;
    end
    reach.adapters <= base_adapters;
    reach.multicast_usable <= base_usable;
    reach.reachable <= reachable_of(reach.usable, base_adapters);

    // Messages
    if (!(status_in.valid && !status_in.ready)) begin
      status_in.valid <= 1'b0;
      if ($urandom_range(0, 99) < message_percent) new_message(0);
    end
    if (!(grant_in.valid && !grant_in.ready)) begin
      grant_in.valid <= 1'b0;
      if ($urandom_range(0, 99) < message_percent) new_message(1);
    end
    if (!(permit_in.valid && !permit_in.ready)) begin
      permit_in.valid <= 1'b0;
      if ($urandom_range(0, 99) < permit_percent) new_message(2);
    end
  endtask

  // Sample what the edge completed, then drive the next cycle
  always @(posedge clk) begin
    sample ();
    if (rst_n && cfg.run) drive();
  end

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic clear_counts();
    foreach (link_bytes[link]) link_bytes[link] = 0;
    foreach (class_bytes[index]) class_bytes[index] = 0;
    unicast_bytes = 0;
    multicast_bytes = 0;
    cells_out = 0;
    cells_in = 0;
    stall_cycles = 0;
    request_queues.delete();
    request_limits.delete();
    queue_cells.delete();
  endtask

  // Count the requests of the window whose packet limit differs from the given one
  function automatic int requests_not_at(int limit);
    int count;
    count = 0;
    foreach (request_limits[index]) if (request_limits[index] != limit) count++;
    return count;
  endfunction

  task automatic start_queues(int queues[$]);
    active_queues = queues;
    refill_packets = 1;
    foreach (queues[index]) begin
      int queue;
      queue = queues[index];
      if (!queue_packets.exists(queue)) queue_packets[queue] = {};
      repeat (initial_packets) add_packet(queue);
      // A queue named twice gets one token
      if (!token_away.exists(queue) || !token_away[queue]) begin
        token_away[queue] = 1'b1;
        pushes.push_back('{queue: queue, due_cycle: cycle + index});
      end
    end
  endtask

  // Stop adding packets and let every queue and message drain
  task automatic drain(string name);
    int waited;
    refill_packets = 0;
    message_percent = 0;
    permit_percent = 0;
    permit_peer = -1;
    link_ready_percent = 100;
    service_ready_percent = 100;
    icell_valid_percent = 100;
    links_flap = 0;
    waited = 0;
    while ((pushes.size() != 0 || dones.size() != 0 || stream.size() != 0 || live_expected() != 0
            || engine_waiting.size() != 0 || engine_busy
            || (message_pending.size() != 0 && !messages_may_drop) || token_away_count() != 0)
           && waited < 50_000) begin
      run_cycles(1);
      waited++;
    end
    run_cycles(50);
    // Give every held multicast packet of an uncovered group its hold-down before it counts as
    // dropped, since each packet waits out its own hold-down in turn
    foreach (expected[index]) begin
      if (expected[index].doomed && expected[index].info.multicast && expected[index].info.first) begin
        run_cycles((int'(cfg.dsp_hold_down) < 5000) ? int'(cfg.dsp_hold_down) + 50 : 5000);
      end
    end
    skip_doomed();
    check(waited < 50_000, $sformatf("%s: drain did not finish", name));
    if (messages_may_drop) begin
      $display("[%0d] %s: %0d messages dropped while their peer was unreachable", cycle, name, message_pending.size());
      message_pending.delete();
    end
    check(expected.size() == 0, $sformatf("%s: %0d cells never left", name, expected.size()));
    check(message_pending.size() == 0, $sformatf("%s: %0d messages never left", name, message_pending.size()));
  endtask

  function automatic int token_away_count();
    int count;
    count = 0;
    foreach (token_away[queue]) if (token_away[queue]) count++;
    return count;
  endfunction

  task automatic finish_test(string name, int failures_before);
    if (events_checked) begin
      check(cell_events - cell_events_at_start == cells_total - cells_at_start, $sformatf(
            "%s: %0d cell events for %0d cells", name, cell_events - cell_events_at_start, cells_total - cells_at_start));
      check(packet_events - packet_events_at_start == packets_total - packets_at_start, $sformatf(
            "%s: %0d packet events for %0d packets", name, packet_events - packet_events_at_start,
            packets_total - packets_at_start));
    end
    if (failures == failures_before) begin
      tests_passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      tests_failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  task automatic defaults();
    events_checked = 1'b1;
    cells_at_start = cells_total;
    packets_at_start = packets_total;
    cell_events_at_start = cell_events;
    packet_events_at_start = packet_events;
    service_ready_percent = 100;
    icell_valid_percent = 100;
    link_ready_percent = 100;
    message_percent = 0;
    permit_percent = 0;
    permit_peer = -1;
    links_flap = 0;
    messages_may_drop = 0;
    initial_packets = 4;
    dones_held = 1'b0;
    token_delay_min = 0;
    token_delay_max = 2;
    packet_min = 64;
    packet_max = 256;
    budget_min = 4096;
    budget_max = 16384;
    base_usable = '1;
    base_adapters = '1;
    cfg.ing_class_strict = '0;
    cfg.ing_class_weight = {NUM_CLASSES{8'd1}};
    cfg.ing_unicast_weight = 8'd1;
    cfg.ing_multicast_weight = 8'd1;
    cfg.ing_burst = 8'd4;
    cfg.dsp_hold_down = '1;
    cfg.dsp_flush_hold = '0;
    flush_target = -1;
    peer_reset.request <= 1'b0;
    peer_reset.open <= '1;
  endtask

  function automatic int queue_of(int port, int tclass);
    return port * NUM_CLASSES + tclass;
  endfunction

  // One cell per cycle from many queues with one-cell packets and one packet per service
  task automatic test_many_queues();
    int failures_before;
    int queues[$];
    failures_before = failures;
    defaults();
    cfg.ing_burst = 8'd1;
    for (int index = 0; index < 64; index++) queues.push_back(queue_of(index * 7 + 1, index % NUM_CLASSES));
    start_queues(queues);
    run_cycles(200);
    clear_counts();
    run_cycles(20_000);
    $display("[%0d] many queues: %0d cells in 20000 cycles", cycle, cells_out);
    check(cells_out >= 19_600, $sformatf("many queues: %0d cells, below one per cycle", cells_out));
    drain("many queues");
    finish_test("one cell per cycle from many queues", failures_before);
  endtask

  // One cell per cycle from a single queue, within and across its services
  task automatic test_single_queue();
    int failures_before;
    failures_before = failures;
    defaults();
    cfg.ing_burst = 8'd255;
    budget_min = 2 ** BALANCE_W - 1;
    budget_max = 2 ** BALANCE_W - 1;
    packet_min = 64;
    packet_max = 1500;
    initial_packets = 300;
    start_queues('{queue_of(300, 2)});
    run_cycles(200);
    clear_counts();
    run_cycles(20_000);
    $display("[%0d] single queue: %0d cells in 20000 cycles, %0d stalled offers", cycle, cells_out, stall_cycles);
    check(stall_cycles == 0, "single queue: the dispatcher held back a cell with every link ready");
    check(cells_out >= 19_000, $sformatf("single queue: %0d cells, below one per cycle", cells_out));
    drain("single queue");
    finish_test("one cell per cycle from one queue", failures_before);
  endtask

  // One-cell packets from a single queue at the default burst, with no other queue to share with
  task automatic test_lone_queue();
    int failures_before;
    real rate;
    failures_before = failures;
    defaults();
    cfg.ing_burst = 8'd16;
    budget_min = 2 ** BALANCE_W - 1;
    budget_max = 2 ** BALANCE_W - 1;
    packet_min = 64;
    packet_max = 64;
    initial_packets = 300;
    start_queues('{queue_of(500, 3)});
    run_cycles(200);
    clear_counts();
    run_cycles(10_000);
    rate = real'(cells_out) / 10_000.0;
    $display("[%0d] lone queue: %0d cells in 10000 cycles, %0.3f per cycle, %0d requests", cycle, cells_out, rate,
             request_limits.size());
    check(rate >= 0.95, $sformatf("lone queue: %0.3f cells per cycle, below 0.95", rate));
    check(request_limits.size() > 0, "lone queue: no service request in the window");
    check(requests_not_at(0) == 0, $sformatf(
          "lone queue: %0d of %0d requests with a packet bound", requests_not_at(0), request_limits.size()));
    drain("lone queue");
    finish_test("one cell per cycle from a lone queue", failures_before);
  endtask

  // Two queues of one class keep the burst bound, and the survivor loses it when the other empties
  task automatic test_shared_burst();
    int failures_before;
    int first;
    int other;
    real share;
    failures_before = failures;
    defaults();
    cfg.ing_burst = 8'd16;
    budget_min = 2 ** BALANCE_W - 1;
    budget_max = 2 ** BALANCE_W - 1;
    packet_min = 64;
    packet_max = 64;
    initial_packets = 300;
    first = queue_of(400, 4);
    other = queue_of(401, 4);
    start_queues('{first, other});
    run_cycles(1000);
    clear_counts();
    run_cycles(5_000);
    share = real'(queue_cells[first]) / real'(cells_out);
    $display("[%0d] shared burst: %0d requests, %0d cells, first queue share %0.3f", cycle, request_limits.size(),
             cells_out, share);
    check(request_limits.size() > 100, "shared burst: too few service requests");
    check(requests_not_at(16) == 0, $sformatf(
          "shared burst: %0d of %0d requests not at the burst of 16", requests_not_at(16), request_limits.size()));
    check(share > 0.45 && share < 0.55, $sformatf("shared burst: first queue share %0.3f", share));

    // Empty the other queue, then the first one serves alone
    refill_packets = 0;
    queue_packets[other].delete();
    run_cycles(1000);
    refill_packets = 1;
    repeat (300) add_packet(first);
    if (!token_away[first]) pushes.push_back('{queue: first, due_cycle: cycle});
    run_cycles(1000);
    clear_counts();
    run_cycles(5_000);
    $display("[%0d] shared burst: survivor %0d requests, %0d cells", cycle, request_limits.size(), cells_out);
    check(request_limits.size() > 0 && requests_not_at(0) == 0, $sformatf(
          "shared burst: survivor has %0d of %0d requests with a packet bound", requests_not_at(0),
          request_limits.size()));
    check(cells_out >= 4_750, $sformatf("shared burst: survivor %0d cells in 5000 cycles", cells_out));
    drain("shared burst");
    finish_test("burst bound with two queues of one class", failures_before);
  endtask

  // Strict classes take everything while they wait
  task automatic test_strict();
    int failures_before;
    int queues[$];
    longint total;
    failures_before = failures;
    defaults();
    cfg.ing_class_strict = 8'b0110_0000;
    packet_min = 200;
    packet_max = 600;
    for (int index = 0; index < 8; index++) begin
      queues.push_back(queue_of(10 + index, 6));
      queues.push_back(queue_of(10 + index, 5));
      queues.push_back(queue_of(10 + index, 1));
    end
    start_queues(queues);
    run_cycles(500);
    clear_counts();
    run_cycles(20_000);
    total = class_bytes[6] + class_bytes[5] + class_bytes[1];
    $display("[%0d] strict: class 6 %0d bytes, class 5 %0d bytes, class 1 %0d bytes", cycle, class_bytes[6],
             class_bytes[5], class_bytes[1]);
    check(class_bytes[5] * 100 <= total, "strict: lower strict class served while the higher one waited");
    check(class_bytes[1] * 100 <= total, "strict: weighted class served while a strict class waited");

    // Without the higher class, the lower strict class takes its place
    refill_packets = 0;
    foreach (queues[index]) if (queues[index] % NUM_CLASSES == 6) queue_packets[queues[index]].delete();
    run_cycles(500);
    refill_packets = 1;
    for (int index = 0; index < 8; index++) begin
      int queue;
      queue = queue_of(10 + index, 5);
      add_packet(queue);
      if (!token_away[queue]) pushes.push_back('{queue: queue, due_cycle: cycle});
    end
    for (int index = 0; index < 8; index++) begin
      int queue;
      queue = queue_of(10 + index, 1);
      add_packet(queue);
      if (!token_away[queue]) pushes.push_back('{queue: queue, due_cycle: cycle});
    end
    clear_counts();
    run_cycles(10_000);
    total = class_bytes[5] + class_bytes[1];
    $display("[%0d] strict: class 5 %0d bytes, class 1 %0d bytes", cycle, class_bytes[5], class_bytes[1]);
    check(class_bytes[6] == 0 && class_bytes[5] > 0 && class_bytes[1] * 100 <= total,
          "strict: lower strict class not first when alone");
    drain("strict");
    finish_test("strict class priority", failures_before);
  endtask

  // Weighted classes share bytes by weight
  task automatic test_weighted();
    int failures_before;
    int queues[$];
    int weights[3];
    longint total;
    failures_before = failures;
    defaults();
    weights = '{1, 2, 4};
    cfg.ing_class_weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd4, 8'd2, 8'd1};
    packet_min = 64;
    packet_max = 1500;
    budget_min = 2048;
    budget_max = 8192;
    for (int index = 0; index < 6; index++) begin
      for (int tclass = 0; tclass < 3; tclass++) queues.push_back(queue_of(40 + index, tclass));
    end
    start_queues(queues);
    run_cycles(1000);
    clear_counts();
    run_cycles(60_000);
    total = class_bytes[0] + class_bytes[1] + class_bytes[2];
    for (int tclass = 0; tclass < 3; tclass++) begin
      real share;
      real want;
      share = real'(class_bytes[tclass]) / real'(total);
      want = real'(weights[tclass]) / 7.0;
      $display("[%0d] weighted: class %0d share %0.3f, weight share %0.3f", cycle, tclass, share, want);
      check(share > want * 0.9 && share < want * 1.1, $sformatf("weighted: class %0d share %0.3f", tclass, share));
    end
    drain("weighted");
    finish_test("weighted class shares", failures_before);
  endtask

  // Unicast and multicast share bytes by their weights
  task automatic test_split();
    int failures_before;
    int queues[$];
    real share;
    failures_before = failures;
    defaults();
    cfg.ing_unicast_weight = 8'd3;
    cfg.ing_multicast_weight = 8'd1;
    packet_min = 64;
    packet_max = 1500;
    budget_min = 2048;
    budget_max = 8192;
    for (int index = 0; index < 8; index++) begin
      queues.push_back(NUM_VOQS + index);
      queues.push_back(queue_of(60 + index, index));
    end
    start_queues(queues);
    run_cycles(1000);
    clear_counts();
    run_cycles(60_000);
    share = real'(unicast_bytes) / real'(unicast_bytes + multicast_bytes);
    $display("[%0d] split: unicast share %0.3f, weight share 0.750", cycle, share);
    check(share > 0.70 && share < 0.80, $sformatf("split: unicast share %0.3f", share));
    drain("unicast and multicast split");
    finish_test("unicast and multicast split", failures_before);
  endtask

  // A strict class with a single queue takes every service while its token is in service or on its way
  // back, and a second queue of another class waits throughout
  task automatic test_strict_late_token();
    int failures_before;
    int strict_queue;
    int other_queue;
    longint total;
    failures_before = failures;
    defaults();
    cfg.ing_class_strict = 8'b0000_0010;
    cfg.ing_burst = 8'd1;
    packet_min = 1024;
    packet_max = 2048;
    budget_min = 4096;
    budget_max = 17408;
    token_delay_min = 6;
    token_delay_max = 20;
    link_ready_percent = 40;
    strict_queue = queue_of(70, 1);
    other_queue = queue_of(71, 0);
    start_queues('{other_queue, strict_queue});
    run_cycles(1000);
    clear_counts();
    run_cycles(12_000);
    total = class_bytes[0] + class_bytes[1];
    $display("[%0d] strict late token: class 1 %0d bytes, class 0 %0d bytes", cycle, class_bytes[1], class_bytes[0]);
    check(total > 0, "strict late token: nothing sent");
    check(class_bytes[0] * 100 <= total, $sformatf("strict late token: class 0 took %0d of %0d bytes",
                                                    class_bytes[0], total));

    // The strict class is gone, so the other one takes over
    refill_packets = 0;
    queue_packets[strict_queue].delete();
    run_cycles(500);
    refill_packets = 1;
    add_packet(other_queue);
    if (!token_away[other_queue]) pushes.push_back('{queue: other_queue, due_cycle: cycle});
    clear_counts();
    run_cycles(3000);
    $display("[%0d] strict late token: class 0 alone %0d bytes", cycle, class_bytes[0]);
    check(class_bytes[0] > 0, "strict late token: class 0 not served once the strict class emptied");
    drain("strict late token");
    finish_test("strict class with one queue and a late token", failures_before);
  endtask

  // Services of one strict class pile up while the buffer manager holds their done reports, one
  // more than four bits can count. The class keeps its turn while all of them are away, and keeps
  // it after they return until its queues are empty.
  task automatic test_held_dones();
    int failures_before;
    int strict_queues[$];
    int other_queue;
    int waited;
    longint total;
    failures_before = failures;
    defaults();
    cfg.ing_class_strict = 8'b0001_0000;
    cfg.ing_burst = 8'd1;
    packet_min = 64;
    packet_max = 64;
    for (int index = 0; index < HELD_SERVICES; index++) strict_queues.push_back(queue_of(140 + index, 4));
    other_queue = queue_of(170, 0);

    // Pop one service of every strict queue with no done report back
    dones_held = 1'b1;
    clear_counts();
    start_queues(strict_queues);
    waited = 0;
    while (request_queues.size() < HELD_SERVICES && waited < 2000) begin
      run_cycles(1);
      waited++;
    end
    run_cycles(50);
    $display("[%0d] held dones: %0d services of class 4 requested, %0d done reports held", cycle,
             request_queues.size(), dones.size());
    check(request_queues.size() == HELD_SERVICES, $sformatf("held dones: %0d services requested, expected %0d",
                                                           request_queues.size(), HELD_SERVICES));

    // Another class must still wait for the strict class whose services are all away
    start_queues('{other_queue});
    clear_counts();
    run_cycles(500);
    $display("[%0d] held dones: %0d services requested while the strict class was away", cycle,
             request_queues.size());
    check(request_queues.size() == 0, $sformatf(
          "held dones: %0d services of another class while the strict class was away", request_queues.size()));

    // Return the reports, and the strict class goes on ahead of the other one
    dones_held = 1'b0;
    clear_counts();
    run_cycles(3000);
    total = class_bytes[4] + class_bytes[0];
    $display("[%0d] held dones: after the reports class 4 %0d bytes, class 0 %0d bytes", cycle, class_bytes[4],
             class_bytes[0]);
    check(class_bytes[4] > 0, "held dones: the strict class not served after its reports returned");
    check(class_bytes[0] * 100 <= total, $sformatf("held dones: class 0 took %0d of %0d bytes", class_bytes[0],
                                                   total));

    // Once the strict class is empty the other class takes over
    refill_packets = 0;
    foreach (strict_queues[index]) queue_packets[strict_queues[index]].delete();
    run_cycles(500);
    refill_packets = 1;
    add_packet(other_queue);
    if (!token_away[other_queue]) pushes.push_back('{queue: other_queue, due_cycle: cycle});
    clear_counts();
    run_cycles(3000);
    $display("[%0d] held dones: class 0 alone %0d bytes", cycle, class_bytes[0]);
    check(class_bytes[0] > 0 && class_bytes[4] == 0, "held dones: class 0 not served once the strict class emptied");
    drain("held dones");
    finish_test("strict class with more services in flight than four bits hold", failures_before);
  endtask

  // Weighted classes with one queue each share by weight while their tokens come back late
  task automatic test_weighted_one_queue();
    int failures_before;
    real share;
    failures_before = failures;
    defaults();
    cfg.ing_class_weight = {8'd1, 8'd1, 8'd4, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    cfg.ing_burst = 8'd4;
    packet_min = 1024;
    packet_max = 2048;
    budget_min = 4096;
    budget_max = 17408;
    token_delay_min = 6;
    token_delay_max = 20;
    link_ready_percent = 40;
    start_queues('{queue_of(80, 2), queue_of(81, 5)});
    run_cycles(2000);
    clear_counts();
    run_cycles(60_000);
    share = real'(class_bytes[5]) / real'(class_bytes[2] + class_bytes[5]);
    $display("[%0d] weighted one queue: class 5 share %0.3f, weight share 0.800", cycle, share);
    check(share > 0.76 && share < 0.84, $sformatf("weighted one queue: class 5 share %0.3f", share));
    drain("weighted one queue");
    finish_test("weighted classes with one queue each", failures_before);
  endtask

  // Sustained multicast against one unicast queue keeps the split, and the unicast token comes back
  // late while multicast is served with no packet bound
  task automatic test_split_sustained(int unicast_weight);
    int failures_before;
    real share;
    real want;
    failures_before = failures;
    defaults();
    cfg.ing_unicast_weight = 8'(unicast_weight);
    cfg.ing_multicast_weight = 8'd1;
    cfg.ing_burst = 8'd4;
    packet_min = 1024;
    packet_max = 2048;
    budget_min = 4096;
    budget_max = 17408;
    token_delay_min = 4;
    token_delay_max = 12;
    link_ready_percent = 40;
    start_queues('{NUM_VOQS + 0, queue_of(90, 0)});
    run_cycles(2000);
    clear_counts();
    run_cycles(60_000);
    want = real'(unicast_weight) / real'(unicast_weight + 1);
    share = real'(unicast_bytes) / real'(unicast_bytes + multicast_bytes);
    $display("[%0d] split sustained %0d:1: unicast share %0.3f, weight share %0.3f", cycle, unicast_weight, share,
             want);
    check(share > want - 0.04 && share < want + 0.04, $sformatf("split sustained %0d:1: unicast share %0.3f",
                                                               unicast_weight, share));
    drain("split sustained");
    finish_test($sformatf("split %0d:1 against sustained multicast", unicast_weight), failures_before);
  endtask

  // Multicast cells take only links that reach every active adapter of their group
  task automatic test_multicast_groups();
    int failures_before;
    int queues[$];
    logic [NUM_LINKS-1:0] expected_links;
    logic [NUM_LINKS-1:0] used_links;
    failures_before = failures;
    defaults();
    cfg.active_adapters <= {{(NUM_ADAPTERS - 16){1'b0}}, 16'hffff};

    // Links reach a different part of the active adapters each, and only link 9 reaches all of them
    for (int link = 0; link < NUM_LINKS; link++) begin
      base_adapters[link] = '1;
      if (link != 9) base_adapters[link][link % 4] = 1'b0;
    end

    // Group 100 needs adapter 2 (links 0, 1, 3 and others skip it in turn), group 101 needs every
    // active adapter, group 102 names only inactive ones
    for (int group = 100; group < 100 + NUM_MCQS; group++) group_table[group] = '0;
    group_table[100] = NUM_ADAPTERS'(1) << 2;
    group_table[101] = '1;
    group_table[102] = NUM_ADAPTERS'(1) << 40;
    packet_min = 64;
    packet_max = 1500;
    for (int index = 0; index < 3; index++) queues.push_back(NUM_VOQS + index);
    start_queues(queues);
    run_cycles(300);
    clear_counts();
    run_cycles(20_000);
    used_links = '0;
    foreach (link_bytes[link]) if (link_bytes[link] != 0) used_links[link] = 1'b1;
    expected_links = '1;
    $display("[%0d] multicast groups: %0d cells, links used %b", cycle, cells_out, used_links);
    check(cells_out > 10_000, $sformatf("multicast groups: only %0d cells", cells_out));
    check(used_links == expected_links, "multicast groups: a link that covers some group carried nothing");
    drain("multicast groups");

    // A rewritten group takes effect for the packets that start after it
    group_table[100] = NUM_ADAPTERS'(1) << 1;
    start_queues('{NUM_VOQS});
    run_cycles(2000);
    drain("multicast group rewrite");
    foreach (group_table[group]) group_table[group] = '0;
    cfg.active_adapters <= '0;
    finish_test("multicast links cover every active adapter of the group", failures_before);
  endtask

  // Byte share of one class among all classes in the window
  function automatic real class_share(int tclass);
    longint total;
    total = 0;
    foreach (class_bytes[index]) total += class_bytes[index];
    return (total == 0) ? 0.0 : real'(class_bytes[tclass]) / real'(total);
  endfunction

  // A strict multicast class takes every service while it has packets, also while its only token is in
  // service or on its way back, and a class stops under multicast backpressure
  task automatic test_multicast_classes();
    int failures_before;
    int queues[$];
    failures_before = failures;
    defaults();
    cfg.ing_class_strict = 8'b1000_0000;
    packet_min = 200;
    packet_max = 1500;
    for (int index = 0; index < NUM_MCQS; index++) queues.push_back(NUM_VOQS + index);
    start_queues(queues);
    run_cycles(500);
    clear_counts();
    run_cycles(20_000);
    $display("[%0d] multicast strict: class 7 share %0.3f", cycle, class_share(7));
    check(class_share(7) > 0.99, $sformatf("multicast strict: class 7 share %0.3f", class_share(7)));

    // Backpressure on class 7 hands its bytes to the others
    mc_pause <= NUM_MCQS'(1) << 7;
    run_cycles(300);
    clear_counts();
    run_cycles(10_000);
    $display("[%0d] multicast class 7 paused: share %0.3f", cycle, class_share(7));
    check(class_bytes[7] == 0, "multicast pause: a paused class was served");
    for (int tclass = 0; tclass < 7; tclass++) begin
      check(class_bytes[tclass] > 0, $sformatf("multicast pause: class %0d did not take over", tclass));
    end

    // Two paused classes, then release
    mc_pause <= NUM_MCQS'(1) << 7 | NUM_MCQS'(1) << 2;
    run_cycles(300);
    clear_counts();
    run_cycles(5000);
    check(class_bytes[7] == 0 && class_bytes[2] == 0 && class_bytes[5] > 0, "multicast pause: two paused classes");
    mc_pause <= NUM_MCQS'(1) << 7;
    run_cycles(500);
    clear_counts();
    run_cycles(5000);
    $display("[%0d] multicast class 2 released: share %0.3f", cycle, class_share(2));
    check(class_bytes[2] > 0, "multicast pause: class 2 not served again after release");
    mc_pause <= '0;
    run_cycles(500);
    clear_counts();
    run_cycles(10_000);
    $display("[%0d] multicast released: class 7 share %0.3f", cycle, class_share(7));
    check(class_share(7) > 0.99, "multicast pause: class 7 not first again after release");
    drain("multicast classes");
    finish_test("multicast strict classes and backpressure", failures_before);
  endtask

  // A multicast packet whose group no link covers is dropped after the hold-down time and counted,
  // and the traffic behind it moves on
  task automatic test_multicast_drop();
    int failures_before;
    int drops_before;
    int events_before;
    failures_before = failures;
    defaults();
    cfg.active_adapters = {{(NUM_ADAPTERS - 16){1'b0}}, 16'hffff};
    cfg.dsp_hold_down = 20'd300;
    for (int link = 0; link < NUM_LINKS; link++) begin
      base_adapters[link] = '1;
      base_adapters[link][3] = 1'b0;
    end
    group_table[104] = (NUM_ADAPTERS'(1) << 3) | (NUM_ADAPTERS'(1) << 5);
    group_table[101] = NUM_ADAPTERS'(1) << 5;
    packet_min = 64;
    packet_max = 700;
    drops_before = drops_expected;
    events_before = drop_events;
    start_queues('{NUM_VOQS + 4, NUM_VOQS + 1, queue_of(70, 2)});
    run_cycles(200);
    clear_counts();
    run_cycles(20_000);
    $display("[%0d] multicast drop: %0d packets of the uncovered group dropped, %0d unicast and %0d multicast bytes sent",
             cycle, drops_expected - drops_before, unicast_bytes, multicast_bytes);
    check(drops_expected - drops_before > 10, "multicast drop: too few packets of the uncovered group");
    check(unicast_bytes > 0 && class_bytes[1] > 0, "multicast drop: traffic behind the uncovered group stalled");
    check(class_bytes[4] == 0, "multicast drop: a cell of the uncovered group was sent");
    check(cells_out + 300 * (drops_expected - drops_before) <= 20_600, $sformatf(
          "multicast drop: %0d cells sent beside %0d drops, so a drop came before the hold-down", cells_out,
          drops_expected - drops_before));
    drain("multicast drop");
    check(drop_events - events_before == drops_expected - drops_before, $sformatf(
          "multicast drop: %0d drop events for %0d dropped packets", drop_events - events_before,
          drops_expected - drops_before));
    foreach (group_table[group]) group_table[group] = '0;
    cfg.active_adapters = '0;
    finish_test("multicast packet of an uncovered group dropped after the hold-down", failures_before);
  endtask

  // Cells spread evenly in bytes over the links that reach the destination
  task automatic test_spread(string name, logic [NUM_LINKS-1:0] reaching);
    int failures_before;
    int queues[$];
    longint total;
    int used;
    failures_before = failures;
    defaults();
    packet_min = 64;
    packet_max = 1500;
    base_adapters = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (reaching[link]) base_adapters[link] = '1;
    end
    for (int index = 0; index < 16; index++) queues.push_back(queue_of(70 + index, index % NUM_CLASSES));
    start_queues(queues);
    run_cycles(500);
    clear_counts();
    run_cycles(30_000);
    total = 0;
    used = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      total += link_bytes[link];
      if (reaching[link]) used++;
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (reaching[link]) begin
        real ratio;
        ratio = real'(link_bytes[link]) * used / real'(total);
        check(ratio > 0.98 && ratio < 1.02, $sformatf("%s: link %0d carries %0.3f of its share", name, link, ratio));
      end else begin
        check(link_bytes[link] == 0, $sformatf("%s: link %0d used although it does not reach", name, link));
      end
    end
    $display("[%0d] %s: %0d bytes over %0d links", cycle, name, total, used);
    drain(name);
    finish_test(name, failures_before);
  endtask

  // Backpressure everywhere, flapping links, mixed reach, multicast and messages
  task automatic test_random();
    int failures_before;
    int queues[$];
    failures_before = failures;
    defaults();
    service_ready_percent = 60;
    icell_valid_percent = 70;
    link_ready_percent = 60;
    message_percent = 30;
    permit_percent = 15;
    links_flap = 1;
    messages_may_drop = 1;
    packet_min = 64;
    packet_max = 3000;
    budget_min = 1;
    budget_max = 6000;
    cfg.ing_burst = 8'd3;
    cfg.ing_class_strict = 8'b1000_0001;
    for (int link = 0; link < NUM_LINKS; link++) base_adapters[link] = {NUM_ADAPTERS / 32{32'($urandom())}};
    for (int adapter = 0; adapter < NUM_ADAPTERS; adapter++) base_adapters[adapter%NUM_LINKS][adapter] = 1'b1;
    for (int index = 0; index < 40; index++) queues.push_back(queue_of($urandom_range(0, NUM_FPORTS - 1), index % 8));
    queues.push_back(NUM_VOQS + 2);
    queues.push_back(NUM_VOQS + 7);
    start_queues(queues);
    run_cycles(40_000);
    $display("[%0d] random: %0d cells, %0d messages sent, %0d seen", cycle, cells_out, messages_sent, messages_seen);
    drain("random backpressure");
    finish_test("random backpressure and link masking", failures_before);
  endtask

  // Flow status and grants leave together, two messages per cycle, and every one is counted
  task automatic test_message_rate();
    int failures_before;
    int seen_before;
    failures_before = failures;
    defaults();
    message_percent = 100;
    run_cycles(100);
    seen_before = messages_seen;
    run_cycles(5_000);
    $display("[%0d] message rate: %0d messages in 5000 cycles", cycle, messages_seen - seen_before);
    check(messages_seen - seen_before >= 9_800, "message rate: below two messages per cycle");
    drain("message rate");

    // Wait for the counted events to catch up, one per cycle
    run_cycles(6_000);
    check(message_events == messages_seen, $sformatf(
          "message rate: %0d message events for %0d messages", message_events, messages_seen));
    finish_test("two messages per cycle", failures_before);
  endtask

  // Permit messages and grants share their lane in turns, at two messages per cycle in all
  task automatic test_permit_messages();
    int failures_before;
    int seen_before;
    int grants_before;
    int permits_before;
    real permit_share;
    failures_before = failures;
    defaults();
    message_percent = 100;
    permit_percent = 100;
    run_cycles(100);
    seen_before = messages_seen;
    grants_before = grants_seen;
    permits_before = permits_seen;
    run_cycles(5_000);
    permit_share = real'(permits_seen - permits_before) / real'(grants_seen - grants_before + permits_seen - permits_before);
    $display("[%0d] permit messages: %0d messages in 5000 cycles, permit share of the grant lane %0.3f", cycle,
             messages_seen - seen_before, permit_share);
    check(messages_seen - seen_before >= 9_800, "permit messages: below two messages per cycle");
    check(permit_share > 0.45 && permit_share < 0.55, $sformatf("permit messages: share %0.3f", permit_share));
    drain("permit messages");
    run_cycles(6_000);
    check(message_events == messages_seen, $sformatf(
          "permit messages: %0d message events for %0d messages", message_events, messages_seen));
    finish_test("permit messages beside grants", failures_before);
  endtask

  // A permit message that waits for an unreachable peer holds up no grant
  task automatic test_permit_unreachable();
    int failures_before;
    int grants_before;
    int permits_before;
    failures_before = failures;
    defaults();
    base_adapters = {NUM_LINKS{{NUM_ADAPTERS / 2{2'b01}}}};
    cfg.dsp_hold_down = 20'd400;
    permit_peer = 1;
    message_percent = 50;
    permit_percent = 100;
    run_cycles(200);
    permit_percent = 0;
    grants_before = grants_seen;
    permits_before = permits_seen;
    run_cycles(2_000);
    $display("[%0d] unreachable permit messages: %0d grants and %0d permit messages in 2000 cycles", cycle,
             grants_seen - grants_before, permits_seen - permits_before);
    check(grants_seen - grants_before > 300, $sformatf(
          "unreachable permit messages: %0d grants in 2000 cycles", grants_seen - grants_before));
    check(permits_seen == permits_before, "unreachable permit messages: a permit message left");

    // Let every held permit message reach its hold-down while the peer is still unreachable
    message_percent = 0;
    run_cycles(2_500);
    foreach (message_pending[id]) begin
      if (message_peer[id] % 2 == 1) message_pending.delete(id);
    end
    drain("unreachable permit messages");
    finish_test("permit messages to an unreachable peer", failures_before);
  endtask

  // Messages to unreachable peers are dropped, the others arrive once
  task automatic test_unreachable();
    int failures_before;
    failures_before = failures;
    defaults();
    message_percent = 50;
    link_ready_percent = 70;
    base_adapters = {NUM_LINKS{{NUM_ADAPTERS / 2{2'b01}}}};
    run_cycles(5_000);
    foreach (message_pending[id]) begin
      if (message_peer[id] % 2 == 1) message_pending.delete(id);
    end
    drain("unreachable peers");
    finish_test("messages to unreachable peers", failures_before);
  endtask

  // Grants to a peer that is not open are dropped, while its flow status still leaves
  task automatic test_closed_peer_grants();
    int failures_before;
    int grants_before;
    int status_closed;
    failures_before = failures;
    defaults();
    message_percent = 50;
    link_ready_percent = 70;
    run_cycles(200);
    for (int adapter = 1; adapter < NUM_ADAPTERS; adapter += 2) peer_reset.open[adapter] <= 1'b0;
    run_cycles(2);
    closed_grants = 0;
    closed_watch = 1'b1;
    grants_before = grants_seen;
    run_cycles(5_000);
    message_percent = 0;
    run_cycles(100);
    closed_watch = 1'b0;
    $display("[%0d] closed peers: %0d grants in 5000 cycles, %0d of them to a closed peer", cycle,
             grants_seen - grants_before, closed_grants);
    check(closed_grants == 0, $sformatf("closed peers: %0d grants to a peer that is not open", closed_grants));
    check(grants_seen - grants_before > 300, $sformatf(
          "closed peers: %0d grants to open peers in 5000 cycles", grants_seen - grants_before));

    // Forget the dropped grants, every other message must still arrive
    status_closed = 0;
    foreach (message_pending[id]) begin
      if (message_peer[id] % 2 == 1 && message_grant[id]) message_pending.delete(id);
      else if (message_peer[id] % 2 == 1) status_closed++;
    end
    $display("[%0d] closed peers: %0d flow status messages to closed peers still pending", cycle, status_closed);
    check(status_closed == 0, $sformatf("closed peers: %0d flow status messages held", status_closed));
    peer_reset.open <= '1;
    drain("closed peers");
    finish_test("grants to peers that are not open", failures_before);
  endtask

  // Reset under traffic, then offer a token in the first running cycle
  task automatic test_reset();
    int failures_before;
    int queues[$];
    int quiet_violations;
    failures_before = failures;
    defaults();
    link_ready_percent = 80;
    message_percent = 20;
    for (int index = 0; index < 24; index++) queues.push_back(queue_of(200 + index, index % NUM_CLASSES));
    start_queues(queues);
    run_cycles(3000);
    $display("[%0d] reset under traffic", cycle);
    events_checked = 1'b0;
    rst_n <= 1'b0;
    cfg.run <= 1'b0;
    @(posedge clk);
    token.valid <= 1'b0;
    service_done.valid <= 1'b0;
    icell.valid <= 1'b0;
    status_in.valid <= 1'b0;
    grant_in.valid <= 1'b0;
    service.ready <= 1'b0;
    repeat (3) @(posedge clk);

    // Forget what the reset clears
    queue_packets.delete();
    token_away.delete();
    pushes.delete();
    dones.delete();
    stream.delete();
    engine_waiting.delete();
    engine_busy = 1'b0;
    expected.delete();
    message_pending.delete();
    foreach (unicast_seq[adapter]) unicast_seq[adapter] = 0;
    multicast_seq = 0;
    rst_n <= 1'b1;
    quiet_violations = 0;
    repeat (20) begin
      @(posedge clk);
      if (service.valid || link_cell_valid != '0 || link_msg_valid != '0) quiet_violations++;
    end
    check(quiet_violations == 0, $sformatf("reset: %0d outputs before the run", quiet_violations));
    defaults();
    start_queues(queues);
    begin
      push_t first;
      first = pushes.pop_front();
      token.valid <= 1'b1;
      token.queue_id <= IQUEUE_W'(first.queue);
      token.budget <= BALANCE_W'(budget_max);
      token_budget[first.queue] = budget_max;
      token_away[first.queue] = 1'b1;
    end
    cfg.run <= 1'b1;
    run_cycles(5000);
    drain("after reset");
    check(cells_out > 0, "reset: no traffic after reset");
    finish_test("reset under traffic and first-cycle token", failures_before);
  endtask


  // A single multicast queue keeps its share although its token is away for every service
  task automatic test_split_one_queue();
    int failures_before;
    int queues[$];
    real share;
    failures_before = failures;
    defaults();
    cfg.ing_unicast_weight = 8'd3;
    cfg.ing_multicast_weight = 8'd1;
    cfg.ing_burst = 8'd16;
    packet_min = 256;
    packet_max = 1500;
    budget_min = 2048;
    budget_max = 4096;
    link_ready_percent = 20;
    queues.push_back(NUM_VOQS);
    for (int index = 0; index < 16; index++) queues.push_back(queue_of(100 + index, 0));
    start_queues(queues);
    run_cycles(2000);
    clear_counts();
    run_cycles(60_000);
    share = real'(multicast_bytes) / real'(unicast_bytes + multicast_bytes);
    $display("[%0d] split with one multicast queue: multicast share %0.3f, weight share 0.250", cycle, share);
    check(share > 0.2375 && share < 0.2625, $sformatf("split with one multicast queue: multicast share %0.3f", share));
    drain("split with one multicast queue");
    finish_test("unicast and multicast split with one multicast queue", failures_before);
  endtask

  // Lossless multicast starts a packet only on a permit, one packet per service, and binds the permit
  // at the first cell with its class, packet number and receivers. Lossy multicast and unicast run
  // beside it as usual, and a dropped packet binds with no receivers.
  task automatic test_permits();
    int failures_before;
    int queues[$];
    int binds_before;
    int permits_before;
    longint lossless_bytes;
    int unicast_classes[4] = '{0, 4, 6, 7};
    failures_before = failures;
    defaults();
    cfg.mc_permit_enable = 1'b1;
    cfg.lossless = 8'b0010_0110;
    cfg.active_adapters = {{(NUM_ADAPTERS - 64){1'b0}}, {2{32'($urandom())}}};
    cfg.dsp_hold_down = 20'd40;
    link_ready_percent = 80;
    icell_valid_percent = 90;
    packet_min = 64;
    packet_max = 1500;
    permit_delay_max = 40;
    permit_model_on = 1'b1;
    foreach (permits_free[tclass]) permits_free[tclass] = 0;
    foreach (permit_packets[tclass]) permit_packets[tclass] = 0;
    for (int group = 100; group < 100 + NUM_MCQS; group++) group_table[group] = {4{32'($urandom())}};

    // Group 105 of lossless class 5 reaches an adapter that no link covers, so its packets drop
    for (int link = 0; link < NUM_LINKS; link++) base_adapters[link][60] = 1'b0;
    cfg.active_adapters[60] = 1'b1;
    group_table[105][60] = 1'b1;
    group_table[102][60] = 1'b0;
    group_table[101][60] = 1'b0;
    group_table[103][60] = 1'b0;
    for (int index = 1; index < 4; index++) queues.push_back(NUM_VOQS + index);
    queues.push_back(NUM_VOQS + 5);
    // Unicast only in classes without multicast here, so class bytes count multicast alone
    foreach (unicast_classes[index]) queues.push_back(queue_of(40 + index, unicast_classes[index]));
    binds_before = binds_seen;
    permits_before = permits_given;
    start_queues(queues);
    run_cycles(300);
    clear_counts();
    run_cycles(20_000);
    lossless_bytes = class_bytes[1] + class_bytes[2];
    $display("[%0d] permits: %0d binds for %0d permits given, %0d bytes of lossless multicast, %0d of lossy class 3",
             cycle, binds_seen - binds_before, permits_given - permits_before, lossless_bytes, class_bytes[3]);
    check(binds_seen - binds_before > 100, "permits: too few lossless multicast packets started");
    check(class_bytes[3] > lossless_bytes, "permits: lossy multicast held back by the permits");

    // No more permits: lossless multicast stops once the last ones are bound and asks, the rest
    // keeps going
    permit_withheld = 1'b1;
    run_cycles(2000);
    clear_counts();
    run_cycles(3000);
    $display("[%0d] permits withheld: lossless classes 1, 2 and 5 sent %0d, %0d and %0d bytes, class 3 %0d bytes", cycle,
             class_bytes[1], class_bytes[2], class_bytes[5], class_bytes[3]);
    check(class_bytes[1] == 0 && class_bytes[2] == 0 && class_bytes[5] == 0,
          "permits: lossless multicast started with no permit");
    check(class_bytes[3] > 0, "permits: lossy multicast stopped with the lossless classes");
    check(permit.wanted[1] && permit.wanted[2] && !permit.wanted[3], $sformatf(
          "permits: wanted %b while lossless classes wait", permit.wanted));
    permit_withheld = 1'b0;
    drain("permits");
    check(binds_expected.size() == 0, $sformatf("permits: %0d packets never bound", binds_expected.size()));
    binds_expected.delete();
    permit_model_on = 1'b0;
    cfg.mc_permit_enable = 1'b0;
    cfg.lossless = '0;
    cfg.active_adapters = '0;
    foreach (group_table[group]) group_table[group] = '0;
    finish_test("lossless multicast permits", failures_before);
  endtask

  // A destination that no link reaches is flushed after the hold-down, its cells are dropped, and
  // the traffic behind them moves on
  task automatic test_flush();
    int failures_before;
    int queues[$];
    int lost_cycle;
    int flush_cycle;
    int events_before;
    int cells_before;
    int inactive;
    failures_before = failures;
    defaults();
    packet_min = 64;
    packet_max = 700;
    flush_target = port_adapter(90);
    inactive = port_adapter(95);
    cfg.active_adapters = '1;
    cfg.active_adapters[inactive] = 1'b0;
    cfg.dsp_flush_hold = 24'd512;
    flushed_cells = 0;
    events_before = flush_events;
    for (int index = 0; index < 4; index++) queues.push_back(queue_of(90 + index, index));
    for (int link = 0; link < NUM_LINKS; link++) begin
      base_adapters[link][flush_target] = 1'b0;
      base_adapters[link][inactive] = 1'b0;
    end

    // Time the flush from the cycle the destination became unreachable
    lost_cycle = cycle;
    start_queues(queues);
    flush_cycle = -1;
    repeat (2000) begin
      @(posedge clk);
      if (flush_cycle < 0 && flush.flush[flush_target]) flush_cycle = cycle;
    end
    $display("[%0d] flush: adapter %0d flushed %0d cycles after it became unreachable, %0d cells dropped", cycle,
             flush_target, flush_cycle - lost_cycle, flushed_cells);
    check(flush_cycle >= lost_cycle + 512 && flush_cycle <= lost_cycle + 512 + 256 + 4, $sformatf(
          "flush: raised %0d cycles after the loss, hold-down 512", flush_cycle - lost_cycle));
    check(!flush.flush[inactive], "flush: an inactive adapter was flushed");
    check(flush_events - events_before == 1, $sformatf("flush: %0d events for one adapter",
                                                       flush_events - events_before));
    cells_before = cells_out;
    run_cycles(5000);
    check(cells_out - cells_before > 1000, "flush: traffic to reachable destinations stalled behind the flush");
    check(flushed_cells > 0, "flush: no cell of the flushed destination was dropped");

    // Drain with the flush on, then the destination returns and the flush ends
    drain("flush");
    base_adapters = '1;
    repeat (4) @(posedge clk);
    check(!flush.flush[flush_target], "flush: still raised after the destination returned");
    flush_target = -1;
    cfg.active_adapters = '0;
    finish_test("unreachable destination flush", failures_before);
  endtask

  // A peer reset restarts the numbering toward that peer only, and a peer that is not open gets no cell
  task automatic test_peer_reset();
    int failures_before;
    int queues[$];
    int target;
    int applied_before;
    int waited;
    int drops_before;
    failures_before = failures;
    defaults();
    packet_min = 64;
    packet_max = 1200;
    link_ready_percent = 70;
    target = port_adapter(120);
    for (int index = 0; index < 6; index++) queues.push_back(queue_of(120 + index, index));
    start_queues(queues);
    run_cycles(500);
    applied_before = restarts_applied;
    for (int round = 0; round < 40; round++) begin
      peer_reset.adapter <= ADAPTER_W'((round % 3 == 0) ? target : port_adapter(120 + round % 6));
      peer_reset.request <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!peer_reset.done && waited < 10);
      check(peer_reset.done && waited <= 2, $sformatf("peer reset: done after %0d cycles", waited));
      peer_reset.request <= 1'b0;
      run_cycles($urandom_range(1, 60));
    end
    check(restarts_applied - applied_before == 40, $sformatf("peer reset: %0d resets applied for 40 requests",
                                                            restarts_applied - applied_before));

    // A closed peer holds its cells until it opens, and others wait behind them
    peer_reset.open[target] <= 1'b0;
    run_cycles(3000);
    peer_reset.open[target] <= 1'b1;
    run_cycles(1000);
    drain("peer reset");

    // Close an adapter of a multicast group for longer than the hold-down, which must not drop
    cfg.active_adapters = {{(NUM_ADAPTERS - 16){1'b0}}, 16'hffff};
    cfg.dsp_hold_down = 20'd300;
    group_table[101] = (NUM_ADAPTERS'(1) << 3) | (NUM_ADAPTERS'(1) << 5);
    group_table[102] = NUM_ADAPTERS'(1) << 6;
    drops_before = drop_events;
    start_queues('{NUM_VOQS + 1, NUM_VOQS + 2});
    run_cycles(500);
    peer_reset.open[3] <= 1'b0;
    run_cycles(3000);
    clear_counts();
    run_cycles(2000);
    $display("[%0d] closed multicast member: %0d bytes of its group and %0d of an open group sent", cycle,
             class_bytes[1], class_bytes[2]);
    check(class_bytes[1] == 0, "closed multicast member: a cell of its group was sent");
    peer_reset.open[3] <= 1'b1;
    run_cycles(1000);
    drain("closed multicast member");
    check(drop_events == drops_before, $sformatf("closed multicast member: %0d packets dropped",
                                                 drop_events - drops_before));
    foreach (group_table[group]) group_table[group] = '0;
    cfg.active_adapters = '0;
    finish_test("peer reset and closed peer", failures_before);
  endtask

  initial begin
    cfg = '0;
    cfg.adapter_id = ADAPTER_W'(OWN_ADAPTER);
    cfg.cell_size = CELL_SIZE_256;
    defaults();
    token.valid = 1'b0;
    service_done.valid = 1'b0;
    icell.valid = 1'b0;
    permit.cut = '0;
    status_in.valid = 1'b0;
    grant_in.valid = 1'b0;
    permit_in.valid = 1'b0;
    permit.available = '1;
    permit_model_on = 1'b0;
    permit_withheld = 1'b0;
    permit_delay_max = 1;
    service.ready = 1'b0;
    link_cell_ready = '0;
    link_msg_ready = '0;
    reach.usable = '0;
    reach.adapters = '0;
    reach.multicast_usable = '0;
    reach.peer_xoff = '0;
    mc_pause = '0;
    reach.reachable = '0;
    peer_reset.request = 1'b0;
    peer_reset.adapter = '0;
    peer_reset.open = '1;
    foreach (unicast_seq[adapter]) unicast_seq[adapter] = 0;
    multicast_seq = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    cfg.run <= 1'b1;
    @(posedge clk);
    $display("[%0d] out of reset, traffic starts", cycle);

    test_many_queues();
    test_single_queue();
    test_lone_queue();
    test_shared_burst();
    test_strict();
    test_weighted();
    test_split();
    test_split_one_queue();
    test_strict_late_token();
    test_held_dones();
    test_weighted_one_queue();
    test_split_sustained(1);
    test_split_sustained(3);
    test_multicast_groups();
    test_multicast_classes();
    test_multicast_drop();
    test_permits();
    test_spread("spread over all links", '1);
    test_spread("spread over masked links", 16'b1000_0110_0001_1010);
    test_random();
    test_flush();
    test_peer_reset();
    test_unreachable();
    test_closed_peer_grants();
    message_events = 0;
    messages_seen = 0;
    test_message_rate();
    test_permit_messages();
    test_permit_unreachable();
    test_reset();

    $display("%0d checks, %0d failures", checks, failures);
    $display("dsp: %0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("[%0d] FAIL watchdog expired", cycle);
    $display("dsp: %0d passed, %0d failed", tests_passed, tests_failed + 1);
    $finish;
  end

endmodule

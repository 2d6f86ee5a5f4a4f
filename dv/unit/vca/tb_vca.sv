// VOQ credit accounting unit testbench

module tb_vca;
  import bvx_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned LIMIT = 20_000;
  localparam int unsigned MAX_PACKET_BYTES = 9216;
  localparam int unsigned STEP = 1024;
  localparam int unsigned CREDIT = 2048;
  localparam int unsigned CELL = 256;
  localparam int unsigned NUM_TEST_QUEUES = 7;
  localparam int unsigned MC_QUEUE = NUM_VOQS + 3;
  localparam int unsigned REFRESH = 8192;
  localparam int unsigned REFRESH_SLACK = 32;
  localparam int unsigned LOST_QUEUE = 700;
  localparam int unsigned IDLE_QUEUE = 1500;
  localparam int unsigned COVERED_QUEUE = 1501;
  localparam int unsigned MEETING_QUEUE = 1600;
  localparam int unsigned AGING_QUEUE = 1700;
  localparam int unsigned ECHO_QUEUE = 1800;
  localparam int unsigned RESTART_QUEUE = 1900;
  localparam int unsigned RESTART_OTHER = 1901;
  localparam int unsigned RESTART_PEER = 30;
  localparam int unsigned FLUSH_QUEUE = 1950;
  localparam int unsigned FLUSH_PEER = 40;
  localparam int unsigned DEBT_QUEUE = 1970;
  localparam int unsigned DEBT_PEER = 60;
  localparam int unsigned SERVICE_QUEUE = 1960;
  localparam int unsigned SERVICE_PEER = 45;
  localparam int unsigned SENT_LAG = 24;
  localparam int unsigned SWEEP_QUEUE = 1910;
  localparam int unsigned SWEEP_PEER = 50;
  localparam int unsigned AGING = 3000;
  localparam int unsigned AGING_SLACK = 64;

  typedef logic [TOTAL_W-1:0] total_t;

  logic    clk;
  logic    rst_n;
  config_t cfg;
  vca_events_t events;

  bvx_enqueue_if enqueue (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_service_done_if service_done (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_icell_if cells (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_token_if token (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_topup_if topup (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_flush_if unreachable (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_peer_reset_if peer_reset (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_msg_if grant_in (
    .clk(clk),
    .rst_n(rst_n)
  );
  bvx_msg_if status_out (
    .clk(clk),
    .rst_n(rst_n)
  );

  bvx_vca u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .enqueue(enqueue),
    .service_done(service_done),
    .cells(cells),
    .token(token),
    .topup(topup),
    .flush(unreachable),
    .peer_reset(peer_reset),
    .grant_in(grant_in),
    .status_out(status_out),
    .events(events)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Reference model of one source's credit accounting
  // ---------------------------------------------------------------------------

  typedef struct {
    total_t queued;
    total_t cells;
    total_t sent;
    total_t finished;
    total_t dequeued;
    total_t dequeued_cells;
    total_t granted;
    total_t granted_cells;
    total_t queued_base;
    total_t cells_base;
    total_t credit_base;
    total_t credit;
    logic   token_out;
    logic   sent_unreported;
    int     adapter;
    int     lane;
    int     packets[$];
  } queue_model_t;

  typedef struct {
    logic   seen;
    total_t queued;
    total_t cells;
    total_t sent;
    total_t aged;
  } report_t;

  typedef struct {
    int queue;
    int budget;
    int ready_cycle;
  } held_token_t;

  typedef struct {
    int queue;
    int bytes;
    int cells;
    int packets;
    bit empty;
    bit flushed;
    int due_cycle;
    int start_mark;
  } done_t;

  typedef struct {
    int queue;
    int bytes;
  } start_t;

  queue_model_t model[int];
  report_t      report[int];
  total_t       egress_granted[int];
  total_t       egress_echo[int];

  // Queued total that a flow status of the enqueue lane must reach, per queue
  total_t       status_due[int];
  int           status_due_cycle[int];
  int           enqueue_status_expected;
  int           test_queues[NUM_TEST_QUEUES];
  held_token_t  tokens[$];
  done_t        dones[$];
  start_t       starts[$];
  start_t       ending[$];
  int           starts_pushed;
  int           starts_taken;
  int           packets_ended;

  // Packet ends of one watched queue, for the sent total that its flow status must reach
  int           lag_queue;
  int           lag_cycle[$];
  total_t       lag_finished[$];
  total_t       lag_due;
  int           lag_checks;

  // Aging is accepted only on queues that a directed case watches
  bit           aging_allowed[int];
  int           aged_cycle[int];
  int           drain_cycle[int];

  // Packets offered and served per queue, for the empty flag of the buffer manager
  int           driven_packets[int];
  total_t       driven_cells[int];
  int           served_packets[int];
  int           done_queue_now;
  bit           flushed_done;

  int           cycle;
  int           failures;
  int           checks;
  int           tests_passed;
  int           tests_failed;
  int           failures_at_start;
  int           expect_clamped;
  int           expect_stale;
  int           expect_grants;
  int           seen_clamped;
  int           seen_stale;
  int           seen_grants;
  int           seen_status_events;
  int           seen_aged_events;
  int           seen_refresh_events;
  int           seen_topup_events;
  int           topups_offered;
  int           seen_echo_wait_events;
  int           expect_echo_waits;
  int           seen_charge_events;
  int           expect_charges;
  int           seen_restart_events;
  int           status_messages;
  int           tokens_seen;
  int           topups_taken;
  int           topups_dropped;
  int           services;

  // Flow status per queue, and one message the network loses
  int           statuses_of[int];
  int           last_status_cycle[int];
  int           drop_queue;
  int           dropped_cycle;
  report_t      dropped;

  // Stimulus controls
  int           enqueue_percent;
  int           grant_percent;
  int           done_percent;
  int           status_ready_percent;
  int           noise_percent;
  bit           serving;

  function automatic logic ahead(total_t a, total_t b);
    total_t difference;
    difference = a - b;
    return (difference != 0) && !difference[TOTAL_W-1];
  endfunction

  function automatic int signed_total(total_t value);
    return int'($signed(value));
  endfunction

  function automatic int balance_of(int queue);
    return signed_total(model[queue].credit - model[queue].dequeued);
  endfunction

  function automatic bit unicast_queue(int queue);
    return queue < NUM_VOQS;
  endfunction

  // Echo in the cell numbering of the queue, and the totals that flow status shows after a restart
  function automatic total_t echo_of(int queue);
    return model[queue].granted_cells + model[queue].cells_base;
  endfunction

  function automatic total_t aged_of(int queue);
    return model[queue].granted - model[queue].credit + model[queue].credit_base;
  endfunction

  function automatic total_t cells_driven(int queue);
    return driven_cells.exists(queue) ? driven_cells[queue] : total_t'(0);
  endfunction

  // Budget of a unicast token, the balance capped at 64 bytes per echoed cell not yet started
  function automatic int expected_budget(int queue);
    int room;
    room = int'(echo_of(queue) - model[queue].dequeued_cells) * 64;
    return (balance_of(queue) < room) ? balance_of(queue) : room;
  endfunction

  task automatic fail(string text);
    failures++;
    $display("[%0d] FAIL %s", cycle, text);
  endtask

  task automatic check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endtask

  // Apply a grant exactly as the specification orders it
  task automatic model_grant(int queue, total_t bytes, total_t cells);
    bit bytes_ahead;
    bit cells_ahead;
    int balance;
    expect_grants++;
    bytes_ahead = ahead(bytes, model[queue].granted);
    cells_ahead = ahead(cells, model[queue].granted_cells);
    if (!bytes_ahead && !cells_ahead) begin
      expect_stale++;
      return;
    end
    if (cells_ahead) model[queue].granted_cells = cells;
    if (bytes_ahead) begin
      model[queue].credit += bytes - model[queue].granted;
      model[queue].granted = bytes;
      balance = balance_of(queue);
      if (balance > int'(cfg.vca_balance_limit)) begin
        expect_clamped++;
        model[queue].credit = model[queue].dequeued + total_t'(cfg.vca_balance_limit);
      end
    end
  endtask

  task automatic model_done(int queue, int bytes);
    model[queue].sent += total_t'(bytes);
    model[queue].token_out = 1'b0;
    check(model[queue].sent == model[queue].dequeued || !unicast_queue(queue), $sformatf(
          "queue %0d done before its packet starts", queue));
  endtask

  // A packet start charges the balance at once
  task automatic model_dequeue(int queue, int bytes);
    check(model.exists(queue) && model[queue].token_out, $sformatf("packet start on queue %0d without token", queue));
    model[queue].dequeued += total_t'(bytes);
    model[queue].dequeued_cells += total_t'((bytes + CELL - 1) / CELL);
    check(balance_of(queue) > -int'(cfg.max_packet), $sformatf(
          "queue %0d balance %0d below bound", queue, balance_of(queue)));
    check(!ahead(model[queue].dequeued_cells, echo_of(queue)), $sformatf(
          "queue %0d started a packet beyond the echo (cells %0d, echo %0d)", queue, model[queue].dequeued_cells,
          echo_of(queue)));
  endtask

  // The last cell of a packet adds it to the sent total that flow status reports
  task automatic model_finish(int queue, int bytes);
    check(model.exists(queue) && model[queue].token_out, $sformatf("packet end on queue %0d without token", queue));
    model[queue].finished += total_t'(bytes);
    check(!ahead(model[queue].finished, model[queue].dequeued), $sformatf(
          "queue %0d ended a packet that did not start", queue));
    if (queue == lag_queue) begin
      lag_cycle.push_back(cycle);
      lag_finished.push_back(model[queue].finished);
    end
  endtask

  task automatic model_enqueue(int queue, int bytes, int cells);
    model[queue].queued += total_t'(bytes);
    model[queue].cells += total_t'(cells);
    model[queue].packets.push_back(bytes);
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic idle_inputs();
    done_queue_now = -1;
    enqueue.valid <= 1'b0;
    service_done.valid <= 1'b0;
    grant_in.valid <= 1'b0;
    cells.valid <= 1'b0;
    cells.ready <= 1'($urandom_range(0, 1));
  endtask

  // Show the last cell of the packet in progress, else the first cell of the next packet start, or
  // a middle cell that must not count
  task automatic drive_start(bit ready_now, bit middle_cell);
    ingress_cell_t info;
    start_t        start;
    bit            ending_now;
    ending_now = (ending.size() > 0);
    start = ending_now ? ending[0] : starts[0];
    info = '0;
    info.queue_id = IQUEUE_W'(start.queue);
    info.packet_bytes = PKT_LEN_W'(start.bytes);
    info.first = !ending_now && !middle_cell;
    info.last = !middle_cell && (ending_now || start.bytes <= int'(CELL));
    info.multicast = !unicast_queue(start.queue);
    cells.valid <= 1'b1;
    cells.ready <= ready_now;
    cells.info <= info;
    if (ready_now && !middle_cell) begin
      if (ending_now) begin
        void'(ending.pop_front());
        packets_ended++;
      end else begin
        void'(starts.pop_front());
        starts_taken++;
        if (start.bytes <= int'(CELL)) packets_ended++;
        else ending.push_back(start);
      end
    end
  endtask

  // Send every pending packet start and end, one cell per cycle
  task automatic flush_starts();
    while (starts.size() > 0 || ending.size() > 0) begin
      @(posedge clk);
      idle_inputs();
      drive_start(1'b1, 1'b0);
    end
  endtask

  task automatic drive_enqueue(int queue, int bytes);
    int cells;
    cells = (bytes + CELL - 1) / CELL;
    driven_packets[queue]++;
    if (!driven_cells.exists(queue)) driven_cells[queue] = 0;
    driven_cells[queue] += total_t'(cells);
    if (done_queue_now == queue) service_done.empty <= 1'b0;
    enqueue.valid <= 1'b1;
    enqueue.queue_id <= IQUEUE_W'(queue);
    enqueue.bytes <= PKT_LEN_W'(bytes);
    enqueue.cells <= (CELL_INDEX_W + 1)'(cells);
    enqueue.dst_adapter <= ADAPTER_W'(model[queue].adapter);
    enqueue.dst_lane <= LANE_W'(model[queue].lane);
  endtask

  task automatic drive_grant(int queue, total_t bytes, total_t cells);
    peer_message_t message;
    message = '0;
    message.peer = ADAPTER_W'(model[queue].adapter);
    message.message.msg_type = MSG_GRANT;
    message.message.port = FPORT_W'(queue >> CLASS_W);
    message.message.tclass = CLASS_W'(queue);
    message.message.total0 = bytes;
    message.message.total1 = cells;
    if (!egress_echo.exists(queue) || ahead(cells, egress_echo[queue])) egress_echo[queue] = cells;
    grant_in.valid <= 1'b1;
    grant_in.message <= message;
  endtask

  task automatic drive_done(done_t done);
    service_done.valid <= 1'b1;
    service_done.queue_id <= IQUEUE_W'(done.queue);
    service_done.bytes <= BALANCE_W'(done.bytes);
    service_done.cells <= (ISLOT_W + 1)'(done.cells);
    service_done.packets <= 8'(done.packets);
    service_done.empty <= (driven_packets[done.queue] == served_packets[done.queue]);
    done_queue_now = done.queue;
    flushed_done <= done.flushed;
  endtask

  // Serve a token the way the buffer manager does
  function automatic done_t serve(held_token_t held);
    done_t done;
    int    budget;
    done = '{queue: held.queue, bytes: 0, cells: 0, packets: 0, empty: 0, flushed: 0, due_cycle: 0, start_mark: 0};
    done.flushed = unicast_queue(held.queue) && unreachable.flush[model[held.queue].adapter];
    budget = held.budget;
    while (budget > 0 && model[held.queue].packets.size() > 0 && done.packets < int'(cfg.ing_burst)) begin
      int bytes;
      bytes = model[held.queue].packets.pop_front();
      if (!done.flushed) begin
        starts.push_back('{queue: held.queue, bytes: bytes});
        starts_pushed++;
      end
      budget -= bytes;
      done.bytes += bytes;
      done.cells += (bytes + CELL - 1) / CELL;
      done.packets++;
      served_packets[held.queue]++;
    end
    done.empty = (model[held.queue].packets.size() == 0);
    done.due_cycle = cycle + 1 + $urandom_range(0, 12);
    done.start_mark = starts_pushed;
    return done;
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling at every edge: inputs taken, then outputs
  // ---------------------------------------------------------------------------

  // Events of one cycle apply as if the service done came first, then the grant
  task automatic sample_inputs();
    if (cells.valid && cells.ready && cells.info.first && unicast_queue(cells.info.queue_id)) begin
      model_dequeue(cells.info.queue_id, cells.info.packet_bytes);
    end
    if (cells.valid && cells.ready && cells.info.last && unicast_queue(cells.info.queue_id)) begin
      model_finish(cells.info.queue_id, cells.info.packet_bytes);
    end
    if (service_done.valid && service_done.empty) drain_cycle[service_done.queue_id] = cycle;
    if (service_done.valid && flushed_done) begin
      model[service_done.queue_id].dequeued += total_t'(service_done.bytes);
      model[service_done.queue_id].dequeued_cells += total_t'(service_done.cells);
      model[service_done.queue_id].finished += total_t'(service_done.bytes);
    end
    if (service_done.valid) model_done(service_done.queue_id, service_done.bytes);
    if (grant_in.valid && grant_in.ready) begin
      model_grant(voq_index(grant_in.message.message.port, grant_in.message.message.tclass),
                  grant_in.message.message.total0, grant_in.message.message.total1);
    end

    // Credit used is judged on the balance after every event of the cycle
    if (service_done.valid && unicast_queue(service_done.queue_id)) begin
      model[service_done.queue_id].sent_unreported = (service_done.bytes != 0) &&
        (balance_of(service_done.queue_id) <= 0);
    end
    if (enqueue.valid) begin
      int     queue;
      bit     needy_before;
      bit     needy_after;
      queue = enqueue.queue_id;
      needy_before = ahead(model[queue].queued, model[queue].credit);
      model_enqueue(queue, enqueue.bytes, enqueue.cells);
      needy_after = ahead(model[queue].queued, model[queue].credit);
      expect_enqueue_status(queue, (needy_after && !needy_before) || balance_of(queue) > 0);
    end

    // A service that leaves packets behind a positive balance but outside the echo is an echo wait
    if (service_done.valid && unicast_queue(service_done.queue_id)) begin
      int queue;
      queue = service_done.queue_id;
      if (flushed_done && service_done.bytes != 0) expect_charges++;
      if (!flushed_done && model[queue].queued != model[queue].sent && balance_of(queue) > 0
          && !ahead(echo_of(queue), model[queue].dequeued_cells)) begin
        expect_echo_waits++;
      end
    end
  endtask

  // An append that makes the queue needy or finds credit must be reported. The pending set merges
  // triggers, so one later flow status that shows the new queued total answers all of them.
  task automatic expect_enqueue_status(int queue, bit due);
    if (!due || !unicast_queue(queue) || (aging_allowed.exists(queue) && aging_allowed[queue])) return;
    enqueue_status_expected++;
    if (!status_due.exists(queue)) status_due_cycle[queue] = cycle;
    status_due[queue] = model[queue].queued;
  endtask

  task automatic sample_outputs();
    if (token.valid) begin
      int queue;
      queue = token.queue_id;
      tokens_seen++;
      check(model.exists(queue), $sformatf("token for unknown queue %0d", queue));
      if (model.exists(queue)) begin
        check(!model[queue].token_out, $sformatf("second token for queue %0d", queue));
        check(model[queue].queued != model[queue].sent, $sformatf("token for empty queue %0d", queue));
        if (unicast_queue(queue) && unreachable.flush[model[queue].adapter]) begin
          check(token.budget == '1, $sformatf("queue %0d toward a flushed adapter got budget %0d", queue,
                                             token.budget));
        end else if (unicast_queue(queue)) begin
          check(int'(token.budget) > 0 && int'(token.budget) <= balance_of(queue), $sformatf(
                "queue %0d budget %0d against balance %0d", queue, token.budget, balance_of(queue)));
          check(ahead(echo_of(queue), model[queue].dequeued_cells)
                && int'(token.budget) <= 64 * int'(echo_of(queue) - model[queue].dequeued_cells),
                $sformatf("queue %0d budget %0d beyond the echo (cells %0d, echo %0d)", queue, token.budget,
                          model[queue].dequeued_cells, echo_of(queue)));
        end
        model[queue].token_out = 1'b1;
        tokens.push_back('{queue: queue, budget: int'(token.budget), ready_cycle: cycle + $urandom_range(0, 6)});
      end
    end
    // Add a top-up to a token that waits for service, as the engine does, and drop it otherwise
    if (topup.valid) begin
      int queue;
      int index[$];
      queue = topup.queue_id;
      topups_offered++;
      check(unicast_queue(queue) && topup.bytes != 0, $sformatf("top-up of %0d bytes for queue %0d", topup.bytes,
                                                                queue));
      index = tokens.find_first_index(held) with (held.queue == queue);
      if (index.size() != 0) begin
        tokens[index[0]].budget += int'(topup.bytes);
        topups_taken++;
        check(tokens[index[0]].budget <= expected_budget(queue), $sformatf(
              "queue %0d budget %0d after a top-up beyond balance and echo (%0d)", queue, tokens[index[0]].budget,
              expected_budget(queue)));
      end else begin
        topups_dropped++;
      end
    end
    if (status_out.valid && status_out.ready) begin
      int queue;
      message_t message;
      message = status_out.message.message;
      queue = voq_index(message.port, message.tclass);
      status_messages++;
      check(message.msg_type == MSG_FLOW_STATUS, "status message type");
      if (status_due.exists(queue) && !ahead(status_due[queue], message.total0)) status_due.delete(queue);
      check(model.exists(queue), $sformatf("status for unknown queue %0d", queue));
      if (model.exists(queue)) begin
        check(int'(status_out.message.peer) == model[queue].adapter, $sformatf("status peer for queue %0d", queue));
        check(int'(message.reserved[LANE_W-1:0]) == model[queue].lane, $sformatf("status lane for queue %0d", queue));
        check(!ahead(message.total0, model[queue].queued - model[queue].queued_base), $sformatf(
              "queue %0d status queued ahead", queue));
        check(!ahead(message.total1, model[queue].cells - model[queue].cells_base), $sformatf(
              "queue %0d status cells ahead", queue));
        check(!ahead(message.total2, model[queue].finished - model[queue].queued_base), $sformatf(
              "queue %0d status sent ahead", queue));

        // Every packet whose last cell left some cycles before must be in the snapshot
        if (queue == lag_queue) begin
          while (lag_cycle.size() > 0 && lag_cycle[0] <= cycle - int'(SENT_LAG)) begin
            lag_due = lag_finished.pop_front();
            void'(lag_cycle.pop_front());
          end
          lag_checks++;
          check(!ahead(lag_due - model[queue].queued_base, message.total2), $sformatf(
                "queue %0d status sent %0d behind the %0d bytes whose last cell left %0d cycles before", queue,
                message.total2, lag_due - model[queue].queued_base, SENT_LAG));
        end
        if (ahead(message.total3, aged_of(queue)) && aging_allowed.exists(queue)
            && aging_allowed[queue]) begin
          check(message.total3 == aged_of(queue) + model[queue].credit - model[queue].dequeued, $sformatf(
                "queue %0d aged %0d, not its whole balance", queue, signed_total(message.total3 - aged_of(queue))));
          check(model[queue].queued == model[queue].sent && !model[queue].token_out, $sformatf(
                "queue %0d aged while it holds packets or its token is out", queue));
          model[queue].credit = model[queue].dequeued;
          aging_allowed[queue] = 1'b0;
          aged_cycle[queue] = cycle;
        end
        check(!ahead(message.total3, aged_of(queue)), $sformatf("queue %0d status aged ahead", queue));
        check(!report[queue].seen || !ahead(report[queue].queued, message.total0), $sformatf(
              "queue %0d status queued went back", queue));
        if (queue == drop_queue) begin
          drop_queue = -1;
          dropped_cycle = cycle;
          dropped = '{
            seen: 1,
            queued: message.total0,
            cells: message.total1,
            sent: message.total2,
            aged: message.total3
          };
          $display("[%0d] flow status of queue %0d lost", cycle, queue);
        end else begin
          report[queue] = '{
            seen: 1,
            queued: message.total0,
            cells: message.total1,
            sent: message.total2,
            aged: message.total3
          };
          if (!ahead(model[queue].sent - model[queue].queued_base, message.total2)) begin
            model[queue].sent_unreported = 1'b0;
          end
          statuses_of[queue]++;
          last_status_cycle[queue] = cycle;
        end
      end
    end
    if (events.grant_in) seen_grants++;
    if (events.grant_stale) seen_stale++;
    if (events.credit_clamped) seen_clamped++;
    if (events.status_out) seen_status_events++;
    if (events.credit_aged) seen_aged_events++;
    if (events.status_refresh) seen_refresh_events++;
    if (events.topup) seen_topup_events++;
    if (events.echo_wait) seen_echo_wait_events++;
    if (events.flush_charged) seen_charge_events++;
    if (events.queue_restarted) seen_restart_events++;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  function automatic int pick_queue();
    return test_queues[$urandom_range(0, NUM_TEST_QUEUES-1)];
  endfunction

  function automatic int pick_unicast_queue();
    return test_queues[$urandom_range(0, NUM_TEST_QUEUES-2)];
  endfunction

  task automatic random_grant();
    int     queue;
    int     kind;
    total_t bytes;
    queue = pick_unicast_queue();
    if (driven_packets[queue] == 0) return;
    kind = $urandom_range(0, 99);
    if (kind < noise_percent / 2) begin
      bytes = egress_granted[queue];
    end else if (kind < noise_percent) begin
      bytes = egress_granted[queue] - total_t'($urandom_range(1, 3 * CREDIT));
    end else if (kind < noise_percent + 3) begin
      egress_granted[queue] += total_t'(LIMIT + $urandom_range(1, 4 * CREDIT));
      bytes = egress_granted[queue];
    end else begin
      egress_granted[queue] += total_t'(CREDIT);
      bytes = egress_granted[queue];
    end
    drive_grant(queue, bytes, model[queue].cells);
  endtask

  task automatic stimulus();
    idle_inputs();
    if (!cfg.run) return;

    // Offer at most one of each event per cycle
    if ($urandom_range(0, 99) < enqueue_percent) begin
      int queue;
      queue = pick_queue();
      drive_enqueue(queue, $urandom_range(64, 1500));
    end
    if ($urandom_range(0, 99) < grant_percent) random_grant();

    // Serve tokens and finish services
    if (serving && tokens.size() > 0 && $urandom_range(0, 99) < done_percent) begin
      int index;
      index = $urandom_range(0, tokens.size() - 1);
      if (tokens[index].ready_cycle <= cycle) begin
        dones.push_back(serve(tokens[index]));
        tokens.delete(index);
      end
    end
    if (starts.size() > 0 || ending.size() > 0) begin
      int kind;
      kind = $urandom_range(0, 99);
      drive_start(kind < 80 || kind >= 95, kind >= 90);
    end
    foreach (dones[index]) begin
      if (dones[index].due_cycle <= cycle && dones[index].start_mark <= packets_ended) begin
        drive_done(dones[index]);
        services++;
        dones.delete(index);
        break;
      end
    end
    status_out.ready <= ($urandom_range(0, 99) < status_ready_percent);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      sample_inputs();
      sample_outputs();
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic run_cycles(int count);
    repeat (count) begin
      @(posedge clk);
      stimulus();
    end
  endtask

  // Let every token come back and every message leave
  task automatic settle();
    int quiet;
    int last_activity;
    enqueue_percent = 0;
    grant_percent = 0;
    done_percent = 100;
    status_ready_percent = 100;
    serving = 1;
    quiet = 0;
    last_activity = tokens_seen + services + status_messages;
    while (quiet < 60) begin
      run_cycles(1);
      if (tokens.size() != 0 || dones.size() != 0 || starts.size() != 0 || ending.size() != 0 || tokens_seen + services + status_messages != last_activity) begin
        quiet = 0;
        last_activity = tokens_seen + services + status_messages;
      end else begin
        quiet++;
      end
    end
  endtask

  // Nothing is stranded and every required report went out
  task automatic begin_test();
    failures_at_start = failures;
  endtask

  task automatic end_test(string name);
    if (failures == failures_at_start) begin
      tests_passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      tests_failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  task automatic check_quiet(string phase);
    foreach (model[queue]) begin
      bit backlog;
      backlog = model[queue].queued != model[queue].sent;
      check(!model[queue].token_out, $sformatf("%s: queue %0d token lost", phase, queue));
      if (!unicast_queue(queue)) begin
        check(!backlog, $sformatf("%s: multicast queue %0d stranded", phase, queue));
        continue;
      end
      if (backlog && balance_of(queue) > 0) begin
        check(!ahead(echo_of(queue), model[queue].dequeued_cells), $sformatf(
              "%s: queue %0d stranded with balance %0d", phase, queue, balance_of(queue)));
        check(report[queue].seen && ahead(report[queue].cells, model[queue].granted_cells), $sformatf(
              "%s: queue %0d waits for an echo that its flow status never asked for", phase, queue));
      end
      check(!model[queue].sent_unreported, $sformatf("%s: queue %0d used credit without report", phase, queue));
      if (model[queue].granted != model[queue].credit && driven_packets[queue] != 0) begin
        check(report[queue].seen && report[queue].aged == aged_of(queue), $sformatf(
              "%s: queue %0d clamp not reported", phase, queue));
      end
      if (ahead(model[queue].queued, model[queue].credit)) begin
        check(report[queue].seen && (ahead(report[queue].queued + report[queue].aged, model[queue].granted
              ) || int'(model[queue].queued - report[queue].queued) < STEP), $sformatf(
              "%s: queue %0d need hidden from the destination", phase, queue));
      end
    end
    foreach (status_due[queue]) begin
      fail($sformatf("%s: queue %0d owes the flow status of an append in cycle %0d", phase, queue,
                     status_due_cycle[queue]));
    end
    status_due.delete();
    check(seen_grants == expect_grants, $sformatf(
          "%s: grant events %0d, expected %0d", phase, seen_grants, expect_grants));
    check(seen_stale == expect_stale, $sformatf("%s: stale events %0d, expected %0d", phase, seen_stale, expect_stale));
    check(seen_clamped == expect_clamped, $sformatf(
          "%s: clamp events %0d, expected %0d", phase, seen_clamped, expect_clamped));
    check(seen_status_events == status_messages, $sformatf(
          "%s: status events %0d for %0d messages", phase, seen_status_events, status_messages));
    check(seen_topup_events == topups_offered, $sformatf(
          "%s: top-up events %0d for %0d top-ups", phase, seen_topup_events, topups_offered));
    check(seen_echo_wait_events == expect_echo_waits, $sformatf(
          "%s: echo wait events %0d, expected %0d", phase, seen_echo_wait_events, expect_echo_waits));
    check(seen_charge_events == expect_charges, $sformatf(
          "%s: flush charge events %0d, expected %0d", phase, seen_charge_events, expect_charges));
    $display("[%0d] %s: %0d tokens, %0d services, %0d top-ups taken, %0d dropped, %0d flow status, %0d clamped, %0d stale, %0d echo waits, %0d failures",
             cycle, phase, tokens_seen, services, topups_taken, topups_dropped, status_messages, seen_clamped, seen_stale,
             seen_echo_wait_events, failures);
  endtask

  // Grant every queue that the destination sees as needy
  task automatic answer_needs();
    foreach (model[queue]) begin
      if (!unicast_queue(queue) || !report[queue].seen) continue;
      if (ahead(report[queue].queued + report[queue].aged, egress_granted[queue])) begin
        egress_granted[queue] = report[queue].queued + report[queue].aged;
        @(posedge clk);
        idle_inputs();
        drive_grant(queue, egress_granted[queue], report[queue].cells);
      end else if (!egress_echo.exists(queue) || ahead(report[queue].cells, egress_echo[queue])) begin
        @(posedge clk);
        idle_inputs();
        drive_grant(queue, egress_granted[queue], report[queue].cells);
      end
    end
    @(posedge clk);
    idle_inputs();
  endtask

  // Answer the newest flow status of one queue as the destination does, raising the echo
  task automatic answer_echo(int queue);
    run_cycles(20);
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], report[queue].cells);
    @(posedge clk);
    idle_inputs();
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // Hold one token outside, then meet enqueue, done and grant in one cycle
  task automatic case_meeting(bit same_queue);
    int   queue_a;
    int   queue_b;
    int   queue_c;
    done_t done;
    queue_a = test_queues[0];
    queue_b = same_queue ? queue_a : test_queues[1];
    queue_c = same_queue ? queue_a : test_queues[2];
    serving = 0;
    enqueue_percent = 0;
    grant_percent = 0;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue_a, 700);
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue_a, 900);
    egress_granted[queue_a] += total_t'(CREDIT);
    @(posedge clk);
    idle_inputs();
    drive_grant(queue_a, egress_granted[queue_a], cells_driven(queue_a));
    repeat (12) @(posedge clk);
    idle_inputs();
    check(tokens.size() == 1, $sformatf("meeting: %0d tokens out before the meeting", tokens.size()));
    if (tokens.size() == 0) return;
    done = serve(tokens.pop_front());
    flush_starts();
    egress_granted[queue_c] += total_t'(CREDIT);
    @(posedge clk);
    idle_inputs();
    drive_done(done);
    services++;
    drive_enqueue(queue_b, 300);
    drive_grant(queue_c, egress_granted[queue_c], cells_driven(queue_c));
    @(posedge clk);
    idle_inputs();
    repeat (12) @(posedge clk);
    $display("[%0d] meeting on %s queues: %0d tokens out", cycle, same_queue ? "one" : "three", tokens.size());
    serving = 1;
    settle();
    check_quiet(same_queue ? "meeting on one queue" : "meeting on three queues");
  endtask

  // A grant lands a few cycles after the queue drains, then a packet uses it
  task automatic case_grant_after_drain(int gap);
    int    queue;
    done_t done;
    queue = test_queues[3];
    serving = 0;
    enqueue_percent = 0;
    grant_percent = 0;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 400);
    egress_granted[queue] += total_t'(CREDIT);
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    repeat (12) @(posedge clk);
    idle_inputs();
    if (tokens.size() != 1) begin
      fail($sformatf("drain: %0d tokens out", tokens.size()));
      return;
    end
    done = serve(tokens.pop_front());
    flush_starts();
    check(done.empty, "drain: queue not empty after service");
    @(posedge clk);
    idle_inputs();
    drive_done(done);
    services++;
    repeat (gap) begin
      @(posedge clk);
      idle_inputs();
    end
    egress_granted[queue] += total_t'(CREDIT);
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    @(posedge clk);
    idle_inputs();
    repeat (10) @(posedge clk);
    check(tokens.size() == 0, $sformatf("drain gap %0d: token for an empty queue", gap));
    idle_inputs();
    drive_enqueue(queue, 200);
    @(posedge clk);
    idle_inputs();
    repeat (12) @(posedge clk);
    check(tokens.size() == 0, $sformatf("drain gap %0d: token for a packet outside the echo", gap));
    check(report[queue].cells == model[queue].cells, $sformatf(
          "drain gap %0d: packet appended under credit not reported", gap));
    answer_echo(queue);
    repeat (12) @(posedge clk);
    check(tokens.size() == 1 && tokens[0].budget == expected_budget(queue), $sformatf(
          "drain gap %0d: kept credit not offered to the next packet", gap));
    serving = 1;
    settle();
    check_quiet($sformatf("grant %0d cycles after drain", gap));
  endtask

  // A packet start and a grant over the limit meet in one cycle, and the start is charged first
  task automatic case_start_meets_grant();
    int    queue;
    int    clamped_before;
    done_t done;
    queue = MEETING_QUEUE;
    add_queue(queue, 21, 2);
    serving = 0;
    enqueue_percent = 0;
    grant_percent = 0;
    repeat (3) begin
      @(posedge clk);
      idle_inputs();
      drive_enqueue(queue, 3000);
    end
    egress_granted[queue] += total_t'(2 * CREDIT);
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    repeat (12) @(posedge clk);
    idle_inputs();
    if (tokens.size() != 1) begin
      fail($sformatf("start meets grant: %0d tokens out", tokens.size()));
      return;
    end
    done = serve(tokens.pop_front());
    clamped_before = expect_clamped;
    egress_granted[queue] += total_t'(LIMIT);
    @(posedge clk);
    idle_inputs();
    drive_start(1'b1, 1'b0);
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    flush_starts();
    @(posedge clk);
    idle_inputs();
    drive_done(done);
    services++;
    @(posedge clk);
    idle_inputs();
    repeat (12) @(posedge clk);
    check(expect_clamped == clamped_before + 1, "start meets grant: no clamp expected by the model");
    check(tokens.size() == 1 && tokens[0].budget == expected_budget(queue)
          && balance_of(queue) == LIMIT - 3000 * (done.packets - 1),
          $sformatf("start meets grant: balance %0d, expected %0d", balance_of(queue), LIMIT - 3000 * (done.packets - 1)));
    serving = 1;
    settle();
    check_quiet("start meets grant");
  endtask

  // Run until a queue has drained and its token is home
  task automatic run_until_drained(int queue, string phase);
    int waited;
    waited = 0;
    run_cycles(4);
    while ((model[queue].queued != model[queue].sent || model[queue].token_out || dones.size() != 0)
           && waited < 2000) begin
      run_cycles(1);
      waited++;
    end
    check(waited < 2000, $sformatf("%s: queue %0d did not drain", phase, queue));
    run_cycles(8);
  endtask

  // A credit that lands just after the queue drains is kept for the next packet, and a balance left on
  // a drained queue ages after the aging time and is granted again when a packet arrives
  task automatic case_aging();
    int queue;
    int gap;
    int started;
    int aged_before;
    queue = AGING_QUEUE;
    started = cycle;
    add_queue(queue, 22, 4);
    cfg.vca_aging_time <= 16'(AGING);
    foreach (model[other]) aging_allowed[other] = 1'b1;
    enqueue_percent = 0;
    grant_percent = 0;
    status_ready_percent = 100;
    serving = 1;

    // Drain with nothing left, then take a grant three cycles later
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 1024);
    egress_granted[queue] += total_t'(1024);
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    run_until_drained(queue, "aging");
    check(balance_of(queue) == 0, $sformatf("aging: balance %0d after the first drain", balance_of(queue)));
    repeat (3) begin
      @(posedge clk);
      idle_inputs();
    end
    egress_granted[queue] += total_t'(CREDIT);
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    run_cycles(AGING / 2);
    check(!aged_cycle.exists(queue) && balance_of(queue) == CREDIT, $sformatf(
          "aging: credit after the drain not kept, balance %0d", balance_of(queue)));

    // Spend part of it, then let the rest age
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 600);
    answer_echo(queue);
    run_until_drained(queue, "aging");
    check(balance_of(queue) == CREDIT - 600, $sformatf("aging: kept credit not used, balance %0d", balance_of(queue)));
    aging_allowed[queue] = 1'b1;
    aged_before = seen_aged_events;
    while (!aged_cycle.exists(queue) && cycle - drain_cycle[queue] <= int'(AGING + NUM_VOQS + AGING_SLACK)) begin
      run_cycles(1);
    end
    check(aged_cycle.exists(queue), "aging: balance of a drained queue never aged");
    if (aged_cycle.exists(queue)) begin
      gap = aged_cycle[queue] - drain_cycle[queue];
      $display("[%0d] queue %0d aged %0d bytes %0d cycles after it drained", cycle, queue, CREDIT - 600, gap);
      check(gap >= int'(AGING), $sformatf("aging: aged after %0d cycles, before the aging time", gap));
      check(seen_aged_events > aged_before, "aging: no aging event for an aged balance");
    end

    // A new packet sees no credit and shows its need beyond the granted total
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 800);
    run_cycles(20);
    check(!model[queue].token_out, "aging: token issued on aged credit");
    check(report[queue].queued == model[queue].queued
          && ahead(report[queue].queued + report[queue].aged, model[queue].granted),
          "aging: new packet not shown as need beyond the granted total");
    answer_needs();
    settle();
    check(model[queue].queued == model[queue].sent, "aging: packet after aging stranded");

    // Queues that never held a packet age silently, because their destination is not known
    while (cycle - started <= int'(AGING + NUM_VOQS + AGING_SLACK)) run_cycles(1);
    foreach (model[other]) begin
      if (unicast_queue(other) && !(driven_packets.exists(other) && driven_packets[other] != 0)
          && balance_of(other) > 0) begin
        model[other].credit = model[other].dequeued;
      end
    end
    cfg.vca_aging_time <= '0;
    @(posedge clk);
    foreach (model[other]) aging_allowed[other] = 1'b0;
    check_quiet("aging");
  endtask

  // Duplicate, stale and reordered grants change nothing, a poll is answered
  task automatic case_stale_grants();
    int     queue;
    total_t older;
    int     balance_before;
    int     messages_before;
    queue = test_queues[4];
    serving = 1;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 5000);
    egress_granted[queue] += total_t'(CREDIT);
    older = egress_granted[queue];
    egress_granted[queue] += total_t'(CREDIT);
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, older, cells_driven(queue));
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    @(posedge clk);
    idle_inputs();
    settle();
    balance_before = balance_of(queue);
    messages_before = status_messages;
    check(balance_before <= 0, $sformatf("stale: balance %0d left after service", balance_before));
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    @(posedge clk);
    idle_inputs();
    settle();
    check(balance_of(queue) == balance_before, "stale: duplicate grant moved the balance");
    check(status_messages == messages_before + 1, "stale: poll with spent credit not answered once");
    check_quiet("stale and duplicate grants");
  endtask

  // Credit clamped while the queue waits for service is reported, and a packet that arrives after the
  // credit is used shows the destination a need that counts the clamped bytes
  task automatic case_clamp_while_waiting();
    int     queue;
    total_t granted_before;
    queue = test_queues[2];
    serving = 0;
    enqueue_percent = 0;
    grant_percent = 0;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 1000);
    run_cycles(20);
    egress_granted[queue] += total_t'(LIMIT + 3000);
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    run_cycles(20);
    check(
      report[queue].seen && report[queue].aged == aged_of(queue) && report[queue].aged != 0,
      "clamp while waiting: clamped credit not reported as aged");

    // Use the credit and drain the queue, then queue one more packet
    serving = 1;
    while (balance_of(
      queue
    ) > 0) begin
      @(posedge clk);
      idle_inputs();
      drive_enqueue(queue, 1500);
      answer_echo(queue);
      run_cycles(4);
    end
    for (int round = 0; round < 20 && model[queue].queued != model[queue].sent; round++) begin
      answer_needs();
      settle();
    end
    check(model[queue].queued == model[queue].sent, "clamp while waiting: queue did not drain");
    granted_before = model[queue].granted;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 1500);
    run_cycles(20);
    check(report[queue].queued == model[queue].queued && ahead(report[queue].queued + report[queue].aged, granted_before
          ), "clamp while waiting: new packet not shown as need beyond the granted total");
    answer_needs();
    settle();
    check(model[queue].queued == model[queue].sent, "clamp while waiting: last packet stranded");
    check_quiet("clamp while waiting");
  endtask

  // A grant far beyond the limit is clamped and reported as aged
  task automatic case_clamp();
    int queue;
    queue = test_queues[5];
    serving = 0;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 9000);
    @(posedge clk);
    idle_inputs();
    egress_granted[queue] += total_t'(LIMIT + 7000);
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    enqueue_percent = 0;
    grant_percent = 0;
    run_cycles(20);
    check(balance_of(queue) == LIMIT, $sformatf("clamp: balance %0d", balance_of(queue)));
    check(report[queue].seen && report[queue].aged == total_t'(7000), "clamp: excess not reported as aged");
    serving = 1;
    settle();
    check_quiet("clamp");
  endtask

  // Forget everything the reset clears
  task automatic clear_models();
    foreach (model[queue]) begin
      model[queue].queued = 0;
      model[queue].cells = 0;
      model[queue].sent = 0;
      model[queue].finished = 0;
      model[queue].dequeued = 0;
      model[queue].dequeued_cells = 0;
      model[queue].granted = 0;
      model[queue].granted_cells = 0;
      model[queue].queued_base = 0;
      model[queue].cells_base = 0;
      model[queue].credit_base = 0;
      model[queue].credit = 0;
      model[queue].token_out = 0;
      model[queue].sent_unreported = 0;
      model[queue].packets.delete();
      report[queue] = '{seen: 0, queued: 0, cells: 0, sent: 0, aged: 0};
      egress_granted[queue] = 0;
    end
    egress_echo.delete();
    status_due.delete();
    tokens.delete();
    dones.delete();
    starts.delete();
    ending.delete();
    starts_taken = starts_pushed;
    packets_ended = starts_pushed;
    driven_packets.delete();
    driven_cells.delete();
    served_packets.delete();
    expect_clamped = 0;
    expect_stale = 0;
    expect_grants = 0;
    seen_clamped = 0;
    seen_stale = 0;
    seen_grants = 0;
    seen_status_events = 0;
    seen_topup_events = 0;
    topups_offered = 0;
    seen_echo_wait_events = 0;
    expect_echo_waits = 0;
    seen_charge_events = 0;
    expect_charges = 0;
    status_messages = 0;
    tokens_seen = 0;
    services = 0;
  endtask

  // Reset under traffic, stay silent through initialization, then take events from the first cycle
  task automatic case_reset_under_traffic();
    int quiet_violations;
    begin_test();
    enqueue_percent = 70;
    grant_percent = 40;
    done_percent = 50;
    status_ready_percent = 70;
    noise_percent = 10;
    serving = 1;
    run_cycles(3000);
    $display("[%0d] reset under traffic", cycle);
    rst_n <= 1'b0;
    cfg.run <= 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    clear_models();
    rst_n <= 1'b1;
    quiet_violations = 0;
    repeat (INIT_CYCLES) begin
      @(posedge clk);
      if (token.valid || status_out.valid) quiet_violations++;
    end
    check(quiet_violations == 0, $sformatf("reset: %0d outputs during initialization", quiet_violations));
    cfg.run <= 1'b1;
    drive_enqueue(test_queues[0], 500);
    egress_granted[test_queues[0]] = total_t'(CREDIT);
    drive_grant(test_queues[0], egress_granted[test_queues[0]], total_t'(2));
    @(posedge clk);
    idle_inputs();
    repeat (12) @(posedge clk);
    check(tokens.size() == 1 && tokens[0].queue == test_queues[0] && tokens[0].budget == expected_budget(test_queues[0]),
          "reset: events of the first running cycle not taken");

    // A queue that never held a packet since the reset gets a clamped grant and no flow status
    egress_granted[test_queues[1]] = total_t'(LIMIT + 100);
    @(posedge clk);
    idle_inputs();
    drive_grant(test_queues[1], egress_granted[test_queues[1]], 0);
    @(posedge clk);
    idle_inputs();
    repeat (20) @(posedge clk);
    check(!report[test_queues[1]].seen, "reset: flow status for a queue with no known destination");
    check(seen_clamped == 1, "reset: clamp on a queue with no packet not counted");
    run_cycles(5000);
    settle();
    answer_needs();
    settle();
    check_quiet("after reset under traffic");
    end_test("reset under traffic and first-cycle events");
  endtask

  // A reset right after a peer restart, in traffic, leaves every event low until something asks
  // for one. Three restarted queues fill the aging queue with restart requests, which its storage
  // keeps through the reset.
  task automatic case_reset_after_restart();
    int waited;
    int pulses;
    int quiet_violations;
    int restarts_before;
    int aged_before;
    int refresh_before;
    begin_test();
    for (int index = 0; index < 3; index++) add_queue(SWEEP_QUEUE + index, SWEEP_PEER, index);
    enqueue_percent = 0;
    grant_percent = 0;
    status_ready_percent = 100;
    serving = 1;

    // Give each queue toward the peer one packet and its credit
    for (int index = 0; index < 3; index++) begin
      @(posedge clk);
      idle_inputs();
      drive_enqueue(SWEEP_QUEUE + index, 300 + 100 * index);
      drive_grant(SWEEP_QUEUE + index, total_t'(CREDIT), total_t'(2));
      egress_granted[SWEEP_QUEUE + index] = total_t'(CREDIT);
    end
    for (int index = 0; index < 3; index++) run_until_drained(SWEEP_QUEUE + index, "reset after restart");

    // Restart the peer under traffic
    enqueue_percent = 60;
    grant_percent = 30;
    done_percent = 50;
    noise_percent = 10;
    restarts_before = seen_restart_events;
    for (int index = 0; index < 3; index++) report[SWEEP_QUEUE + index] = '{seen: 0, queued: 0, cells: 0, sent: 0, aged: 0};
    peer_reset.adapter <= ADAPTER_W'(SWEEP_PEER);
    peer_reset.request <= 1'b1;
    waited = 0;
    pulses = 0;
    while (pulses == 0 && waited < int'(NUM_VOQS) + 64) begin
      run_cycles(1);
      waited++;
      if (peer_reset.done) pulses++;
    end
    peer_reset.request <= 1'b0;
    for (int index = 0; index < 3; index++) begin
      int queue;
      queue = SWEEP_QUEUE + index;
      model[queue].queued_base = model[queue].sent;
      model[queue].cells_base = model[queue].dequeued_cells;
      model[queue].credit_base = model[queue].dequeued;
      model[queue].credit = model[queue].dequeued;
      model[queue].granted = 0;
      model[queue].granted_cells = 0;
      egress_granted[queue] = 0;
      egress_echo[queue] = 0;
    end
    check(pulses == 1 && seen_restart_events - restarts_before == 3, $sformatf(
          "reset after restart: %0d done pulses, %0d queue restarts", pulses, seen_restart_events - restarts_before));
    run_cycles(200);

    // Reset in mid traffic
    $display("[%0d] reset after the restart of peer %0d", cycle, SWEEP_PEER);
    rst_n <= 1'b0;
    cfg.run <= 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    clear_models();
    restarts_before = seen_restart_events;
    aged_before = seen_aged_events;
    refresh_before = seen_refresh_events;
    rst_n <= 1'b1;

    // Nothing moves through initialization
    quiet_violations = 0;
    repeat (INIT_CYCLES) begin
      @(posedge clk);
      if (token.valid || status_out.valid || peer_reset.done) quiet_violations++;
    end
    check(quiet_violations == 0, $sformatf("reset after restart: %0d outputs during initialization", quiet_violations));
    check(seen_restart_events == restarts_before && seen_aged_events == aged_before
          && seen_refresh_events == refresh_before && seen_grants == 0 && seen_status_events == 0
          && seen_topup_events == 0 && seen_echo_wait_events == 0 && seen_charge_events == 0, $sformatf(
          "reset after restart: events after reset, %0d restarts, %0d aged, %0d refreshes, %0d grants, %0d flow status",
          seen_restart_events - restarts_before, seen_aged_events - aged_before, seen_refresh_events - refresh_before,
          seen_grants, seen_status_events));

    // Traffic from the first running cycle
    cfg.run <= 1'b1;
    enqueue_percent = 60;
    grant_percent = 30;
    run_cycles(3000);
    $display("[%0d] traffic after the reset: %0d tokens, %0d services, %0d flow status", cycle, tokens_seen, services,
             status_messages);
    enqueue_percent = 0;
    grant_percent = 0;
    done_percent = 100;
    waited = 0;
    while ((tokens.size() != 0 || dones.size() != 0 || starts.size() != 0 || ending.size() != 0)
           && waited < 20_000) begin
      run_cycles(1);
      waited++;
    end
    check(waited < 20_000, $sformatf("reset after restart: %0d tokens, %0d services and %0d starts left",
                                     tokens.size(), dones.size(), starts.size()));
    settle();
    answer_needs();
    settle();
    check(seen_restart_events == restarts_before, $sformatf(
          "reset after restart: %0d queue restarts after the reset", seen_restart_events - restarts_before));
    check_quiet("after reset after restart");
    end_test("reset after a peer restart, no event until asked");
  endtask

  // Add a queue outside the random traffic
  task automatic add_queue(int queue, int adapter, int lane);
    model[queue].queued = 0;
    model[queue].cells = 0;
    model[queue].sent = 0;
    model[queue].finished = 0;
    model[queue].dequeued = 0;
    model[queue].dequeued_cells = 0;
    model[queue].granted = 0;
    model[queue].granted_cells = 0;
    model[queue].queued_base = 0;
    model[queue].cells_base = 0;
    model[queue].credit_base = 0;
    model[queue].credit = 0;
    model[queue].token_out = 0;
    model[queue].sent_unreported = 0;
    model[queue].adapter = adapter;
    model[queue].lane = lane;
    report[queue] = '{seen: 0, queued: 0, cells: 0, sent: 0, aged: 0};
    egress_granted[queue] = 0;
  endtask

  // A needy queue whose flow status is lost sends it again after the refresh time, with the same totals
  task automatic case_refresh_after_loss();
    int queue;
    int count_before;
    int refresh_before;
    int gap;
    int deadline;
    queue = LOST_QUEUE;
    add_queue(queue, 9, 3);
    serving = 0;
    enqueue_percent = 0;
    grant_percent = 0;
    status_ready_percent = 100;
    drop_queue = queue;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 1200);
    run_cycles(40);
    check(drop_queue == -1, "refresh: the append sent no flow status");
    count_before = statuses_of[queue];
    refresh_before = seen_refresh_events;
    deadline = int'(REFRESH + NUM_VOQS + REFRESH_SLACK);
    while (statuses_of[queue] == count_before && cycle - dropped_cycle <= deadline) run_cycles(1);
    check(statuses_of[queue] == count_before + 1, $sformatf(
          "refresh: no flow status within %0d cycles of the lost one", deadline));
    if (statuses_of[queue] != count_before) begin
      gap = last_status_cycle[queue] - dropped_cycle;
      $display("[%0d] queue %0d refreshed %0d cycles after the lost flow status", cycle, queue, gap);
      check(gap >= int'(REFRESH), $sformatf("refresh: sent again after %0d cycles, before the refresh time", gap));
      check(seen_refresh_events > refresh_before, "refresh: no refresh event for a refreshed flow status");
      check(report[queue].queued == dropped.queued && report[queue].cells == dropped.cells
            && report[queue].sent == dropped.sent && report[queue].aged == dropped.aged,
            "refresh: totals differ from the lost flow status");
    end
    answer_needs();
    serving = 1;
    settle();
    check(model[queue].queued == model[queue].sent, "refresh: queue did not drain after the grant");
    check_quiet("refresh after a lost flow status");
  endtask

  // Queues that are not needy send no refresh, whether idle with credit or holding a covered packet
  task automatic case_no_refresh_when_served();
    int idle_before;
    int covered_before;
    add_queue(IDLE_QUEUE, 17, 1);
    add_queue(COVERED_QUEUE, 18, 6);
    enqueue_percent = 0;
    grant_percent = 0;
    status_ready_percent = 100;

    // Leave a positive balance on an empty queue
    serving = 1;
    egress_granted[IDLE_QUEUE] = total_t'(CREDIT);
    @(posedge clk);
    idle_inputs();
    drive_grant(IDLE_QUEUE, egress_granted[IDLE_QUEUE], 0);
    @(posedge clk);
    idle_inputs();
    drive_enqueue(IDLE_QUEUE, 500);
    answer_echo(IDLE_QUEUE);
    settle();
    check(model[IDLE_QUEUE].queued == model[IDLE_QUEUE].sent && balance_of(IDLE_QUEUE) > 0,
          "no refresh: idle queue not left empty with credit");

    // Hold the token of a queue whose packet the grant covers
    serving = 0;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(COVERED_QUEUE, 700);
    run_cycles(20);
    egress_granted[COVERED_QUEUE] = total_t'(CREDIT);
    @(posedge clk);
    idle_inputs();
    drive_grant(COVERED_QUEUE, egress_granted[COVERED_QUEUE], cells_driven(COVERED_QUEUE));
    run_cycles(20);
    check(tokens.size() == 1 && tokens[0].queue == COVERED_QUEUE, "no refresh: covered queue token not out");

    // Watch both for more than the refresh time and two sweeps
    idle_before = statuses_of[IDLE_QUEUE];
    covered_before = statuses_of[COVERED_QUEUE];
    run_cycles(REFRESH + 2 * NUM_VOQS);
    check(statuses_of[IDLE_QUEUE] == idle_before, $sformatf(
          "no refresh: idle queue sent %0d flow status", statuses_of[IDLE_QUEUE] - idle_before));
    check(statuses_of[COVERED_QUEUE] == covered_before, $sformatf(
          "no refresh: covered queue sent %0d flow status", statuses_of[COVERED_QUEUE] - covered_before));
    $display("[%0d] no refresh from an idle and a covered queue", cycle);
    serving = 1;
    settle();
    check_quiet("no refresh when not needy");
  endtask

  // A packet queued after the flow status that a grant echoes waits for an echo that covers it
  task automatic case_echo_limit();
    int queue;
    int waits_before;
    queue = ECHO_QUEUE;
    waits_before = seen_echo_wait_events;
    add_queue(queue, 23, 5);
    serving = 1;
    enqueue_percent = 0;
    grant_percent = 0;
    status_ready_percent = 100;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 64);
    run_cycles(20);
    check(report[queue].seen && report[queue].cells == 1, "echo: first packet not reported");

    // Queue a second packet before the grant that echoes one cell arrives
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 64);
    egress_granted[queue] = total_t'(512);
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], total_t'(1));
    run_cycles(60);
    check(model[queue].sent == total_t'(64) && !model[queue].token_out, $sformatf(
          "echo: %0d bytes sent under an echo of one cell", model[queue].sent));
    check(report[queue].cells == 2, "echo: waiting packet not reported");
    check(seen_echo_wait_events == waits_before + 1, $sformatf(
          "echo: %0d echo waits counted for the one service that stopped at the echo",
          seen_echo_wait_events - waits_before));

    // The answer raises the echo and the packet leaves on the credit left
    answer_echo(queue);
    run_until_drained(queue, "echo");
    check(model[queue].sent == total_t'(128) && balance_of(queue) == 384, $sformatf(
          "echo: sent %0d, balance %0d after the echo covers the packet", model[queue].sent, balance_of(queue)));
    check_quiet("echo limit");
  endtask

  // A peer restart shows the packets still queued toward that peer as if just appended and clears
  // the credit, while a queue toward another peer keeps its state
  task automatic case_restart();
    int     queue;
    int     other;
    int     waited;
    int     pulses;
    int     other_balance;
    int     other_statuses;
    int     restarted;
    int     restarts_before;
    queue = RESTART_QUEUE;
    other = RESTART_OTHER;
    add_queue(queue, RESTART_PEER, 3);
    add_queue(other, RESTART_PEER + 1, 3);
    enqueue_percent = 0;
    grant_percent = 0;
    status_ready_percent = 100;

    // Leave credit on both queues, then queue two packets that no echo covers
    serving = 1;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 1000);
    drive_grant(queue, total_t'(2048), total_t'(4));
    egress_granted[queue] = total_t'(2048);
    @(posedge clk);
    idle_inputs();
    drive_enqueue(other, 700);
    drive_grant(other, total_t'(2048), total_t'(3));
    egress_granted[other] = total_t'(2048);
    run_until_drained(queue, "restart");
    run_until_drained(other, "restart");
    serving = 0;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 600);
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 800);
    run_cycles(40);
    check(!model[queue].token_out && balance_of(queue) == 1048, $sformatf(
          "restart: balance %0d before the restart", balance_of(queue)));
    other_balance = balance_of(other);
    other_statuses = statuses_of.exists(other) ? statuses_of[other] : 0;

    // Restart the peer and wait for done, which must come within one sweep
    restarted = 0;
    foreach (model[known]) begin
      if (unicast_queue(known) && model[known].adapter == RESTART_PEER && driven_packets.exists(known)
          && driven_packets[known] != 0) begin
        restarted++;
      end
    end
    restarts_before = seen_restart_events;
    report[queue] = '{seen: 0, queued: 0, cells: 0, sent: 0, aged: 0};
    peer_reset.adapter <= ADAPTER_W'(RESTART_PEER);
    peer_reset.request <= 1'b1;
    waited = 0;
    pulses = 0;
    while (pulses == 0 && waited < int'(NUM_VOQS) + 64) begin
      run_cycles(1);
      waited++;
      if (peer_reset.done) pulses++;
    end
    peer_reset.request <= 1'b0;
    repeat (3) begin
      run_cycles(1);
      if (peer_reset.done) pulses++;
    end
    check(pulses == 1, $sformatf("restart: %0d done pulses within %0d cycles", pulses, waited));
    $display("[%0d] restart of peer %0d done after %0d cycles", cycle, RESTART_PEER, waited);
    check(seen_restart_events - restarts_before == restarted, $sformatf(
          "restart: %0d queue restarts counted for %0d queues toward the peer", seen_restart_events - restarts_before,
          restarted));

    // The destination forgot the flow, so its totals start again
    model[queue].queued_base = model[queue].sent;
    model[queue].cells_base = model[queue].dequeued_cells;
    model[queue].credit_base = model[queue].dequeued;
    model[queue].credit = model[queue].dequeued;
    model[queue].granted = 0;
    model[queue].granted_cells = 0;
    egress_granted[queue] = 0;
    egress_echo[queue] = 0;
    run_cycles(20);
    check(report[queue].seen && report[queue].queued == 1400 && report[queue].cells == 7 && report[queue].sent == 0
          && report[queue].aged == 0, $sformatf(
          "restart: flow status shows queued %0d, cells %0d, sent %0d, aged %0d", report[queue].queued,
          report[queue].cells, report[queue].sent, report[queue].aged));
    check(balance_of(other) == other_balance && statuses_of[other] == other_statuses,
          "restart: a queue toward another peer changed");

    // Credit granted in the new numbering serves both packets
    serving = 1;
    answer_needs();
    settle();
    check(model[queue].queued == model[queue].sent, "restart: queue did not drain after the restart");
    check_quiet("restart");
  endtask

  // Packets that the flush drops count as sent, their bytes are charged to the balance, and the flow
  // recovers with credit from the destination once it is back
  task automatic case_flush();
    int queue;
    int waited;
    int charges_before;
    queue = FLUSH_QUEUE;
    add_queue(queue, FLUSH_PEER, 1);
    enqueue_percent = 0;
    grant_percent = 0;
    status_ready_percent = 100;
    serving = 1;
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 500);
    drive_grant(queue, total_t'(2048), total_t'(2));
    egress_granted[queue] = total_t'(2048);
    run_until_drained(queue, "flush");
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 900);
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 700);
    run_cycles(40);
    check(!model[queue].token_out && model[queue].queued != model[queue].sent, "flush: packets not waiting");

    // The walker hands out the token with an unlimited budget and the engine drops the packets, one
    // per service with the burst of one, and each drop is charged before the next service
    charges_before = seen_charge_events;
    unreachable.flush[FLUSH_PEER] <= 1'b1;
    waited = 0;
    while (model[queue].queued != model[queue].sent && waited < 3 * int'(NUM_VOQS)) begin
      run_cycles(1);
      waited++;
    end
    check(model[queue].queued == model[queue].sent, "flush: packets toward a flushed adapter not dropped");
    unreachable.flush[FLUSH_PEER] <= 1'b0;

    // After the charge and the refresh time the destination sees the drops as sent and a need of 52
    run_cycles(int'(REFRESH) + 2 * int'(NUM_VOQS));
    check(balance_of(queue) == -52, $sformatf("flush: model balance %0d", balance_of(queue)));
    check(seen_charge_events - charges_before == 2, $sformatf(
          "flush: %0d charges counted for two dropped packets", seen_charge_events - charges_before));
    check(report[queue].seen && report[queue].queued == 2100 && report[queue].sent == 2100 && report[queue].aged == 0
          && report[queue].cells == 9, $sformatf(
          "flush: flow status shows queued %0d, sent %0d, aged %0d, cells %0d", report[queue].queued,
          report[queue].sent, report[queue].aged, report[queue].cells));

    // Credit for the debt, then a new packet, and the flow carries on
    answer_needs();
    settle();
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 300);
    run_cycles(30);
    answer_needs();
    settle();
    check(model[queue].queued == model[queue].sent, "flush: packet after the flush not sent");
    check_quiet("flush");
  endtask

  // A flushed queue without credit drops one packet per service, so the walker hands out its token
  // again while the charges keep its balance below zero, and the queue recovers once the flush ends
  task automatic case_flush_in_debt();
    int queue;
    int waited;
    int charges_before;
    int burst;
    int sizes[3];
    queue = DEBT_QUEUE;
    sizes = '{600, 800, 400};
    add_queue(queue, DEBT_PEER, 2);
    burst = cfg.ing_burst;
    cfg.ing_burst = 8'd1;
    enqueue_percent = 0;
    grant_percent = 0;
    status_ready_percent = 100;
    serving = 1;
    foreach (sizes[index]) begin
      @(posedge clk);
      idle_inputs();
      drive_enqueue(queue, sizes[index]);
    end
    run_cycles(40);
    check(!model[queue].token_out && model[queue].queued != model[queue].sent, "flush in debt: packets not waiting");

    // Drop all three packets while the adapter is flushed. The walker visits the queue once in
    // NUM_VOQS cycles and takes two visits per packet, one for the token and one for the charge.
    charges_before = seen_charge_events;
    unreachable.flush[DEBT_PEER] <= 1'b1;
    waited = 0;
    while (model[queue].queued != model[queue].sent && waited < 8 * int'(NUM_VOQS)) begin
      run_cycles(1);
      waited++;
    end
    check(model[queue].queued == model[queue].sent, "flush in debt: packets toward a flushed adapter not dropped");
    run_cycles(20);
    unreachable.flush[DEBT_PEER] <= 1'b0;

    // The destination sees the drops as sent and the whole queued total as need
    run_cycles(int'(REFRESH) + 2 * int'(NUM_VOQS));
    check(balance_of(queue) == -1800, $sformatf("flush in debt: model balance %0d", balance_of(queue)));
    check(seen_charge_events - charges_before == 3, $sformatf(
          "flush in debt: %0d charges counted for three dropped packets", seen_charge_events - charges_before));
    check(report[queue].seen && report[queue].queued == 1800 && report[queue].sent == 1800
          && report[queue].aged == 0 && report[queue].cells == 9, $sformatf(
          "flush in debt: flow status shows queued %0d, sent %0d, aged %0d, cells %0d", report[queue].queued,
          report[queue].sent, report[queue].aged, report[queue].cells));

    // Credit for the debt, then a new packet is sent
    answer_needs();
    settle();
    @(posedge clk);
    idle_inputs();
    drive_enqueue(queue, 300);
    run_cycles(30);
    answer_needs();
    settle();
    cfg.ing_burst = 8'(burst);
    check(model[queue].queued == model[queue].sent, "flush in debt: packet after the flush not sent");
    check_quiet("flush in debt");
  endtask

  // One long service of small packets: flow status during the service reports every packet whose
  // last cell has left, not the sent total from before the service
  task automatic case_sent_during_service();
    int queue;
    int burst;
    queue = SERVICE_QUEUE;
    add_queue(queue, SERVICE_PEER, 3);
    burst = cfg.ing_burst;
    cfg.ing_burst = 8'd255;
    lag_queue = queue;
    lag_cycle.delete();
    lag_finished.delete();
    lag_due = 0;
    lag_checks = 0;
    enqueue_percent = 0;
    grant_percent = 0;
    done_percent = 100;
    status_ready_percent = 100;
    noise_percent = 0;
    serving = 1;

    // Queue 150 packets of 64 to 400 bytes without credit
    for (int index = 0; index < 150; index++) begin
      @(posedge clk);
      stimulus();
      drive_enqueue(queue, $urandom_range(64, 400));
    end
    run_cycles(20);

    // Grant them all with their echo, then keep appending while the service runs
    egress_granted[queue] = model[queue].queued + total_t'(2 * CREDIT);
    @(posedge clk);
    idle_inputs();
    drive_grant(queue, egress_granted[queue], cells_driven(queue));
    for (int index = 0; index < 400; index++) begin
      @(posedge clk);
      stimulus();
      if (index % 8 == 7) drive_enqueue(queue, 64);
    end
    $display("[%0d] long service: %0d services, %0d bytes ended, %0d flow status checked against the ended bytes",
             cycle, services, model[queue].finished, lag_checks);
    check(lag_checks >= 20, $sformatf("long service: only %0d flow status during the service", lag_checks));
    lag_queue = -1;
    answer_needs();
    settle();
    answer_needs();
    settle();
    cfg.ing_burst = 8'(burst);
    check(model[queue].queued == model[queue].sent, "long service: queue did not drain");
    check_quiet("long service");
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  task automatic random_phase(string name, int cycles, int enqueue_p, int grant_p, int done_p, int ready_p,
                              int noise_p);
    enqueue_percent = enqueue_p;
    grant_percent = grant_p;
    done_percent = done_p;
    status_ready_percent = ready_p;
    noise_percent = noise_p;
    serving = 1;
    begin_test();
    $display("[%0d] %s: %0d cycles", cycle, name, cycles);
    for (int chunk = 0; chunk < cycles / 2000; chunk++) begin
      run_cycles(2000);
      answer_needs();
    end
    settle();
    answer_needs();
    settle();
    check_quiet(name);
    end_test(name);
  endtask

  initial begin
    test_queues = '{5, 6, 13, 2047, 4095, 100, MC_QUEUE};
    foreach (test_queues[index]) begin
      int queue;
      queue = test_queues[index];
      model[queue].queued = 0;
      model[queue].cells = 0;
      model[queue].sent = 0;
      model[queue].finished = 0;
      model[queue].dequeued = 0;
      model[queue].dequeued_cells = 0;
      model[queue].granted = 0;
      model[queue].granted_cells = 0;
      model[queue].queued_base = 0;
      model[queue].cells_base = 0;
      model[queue].credit_base = 0;
      model[queue].credit = 0;
      model[queue].token_out = 0;
      model[queue].sent_unreported = 0;
      model[queue].adapter = (index * 37 + 5) % NUM_ADAPTERS;
      model[queue].lane = index % NUM_LANES;
      report[queue] = '{seen: 0, queued: 0, cells: 0, sent: 0, aged: 0};
      egress_granted[queue] = 0;
    end

    unreachable.flush = '0;
    peer_reset.request = 1'b0;
    peer_reset.adapter = '0;
    peer_reset.open = '1;
    cfg = '0;
    cfg.max_packet = PKT_LEN_W'(MAX_PACKET_BYTES);
    cfg.vca_balance_limit = BALANCE_W'(LIMIT);
    cfg.vca_status_step = 16'(STEP);
    cfg.vca_refresh_time = 16'(REFRESH);
    drop_queue = -1;
    lag_queue = -1;
    cfg.ing_burst = 8'd4;
    cfg.cell_size = CELL_SIZE_256;
    status_out.ready = 1'b1;
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (INIT_CYCLES) @(posedge clk);
    cfg.run <= 1'b1;
    @(posedge clk);
    $display("[%0d] initialization done, traffic starts", cycle);

    begin_test();
    case_meeting(1);
    end_test("enqueue, done and grant on one queue in one cycle");
    begin_test();
    case_meeting(0);
    end_test("enqueue, done and grant on three queues in one cycle");
    begin_test();
    for (int gap = 0; gap < 6; gap++) case_grant_after_drain(gap);
    end_test("grant just after the queue drains");
    begin_test();
    case_aging();
    end_test("credit kept after a drain, then aged and granted again");
    begin_test();
    case_echo_limit();
    end_test("credit spent only on packets inside the echo");
    begin_test();
    case_start_meets_grant();
    end_test("packet start and grant over the limit in one cycle");
    begin_test();
    case_stale_grants();
    end_test("stale, duplicate and reordered grants");
    begin_test();
    case_clamp();
    end_test("clamp reported as aged");
    begin_test();
    case_clamp_while_waiting();
    end_test("credit clamped while waiting is granted again");
    random_phase("random, heavy collisions", 20_000, 70, 50, 60, 80, 10);
    random_phase("random, status backpressure", 20_000, 50, 40, 40, 20, 20);
    random_phase("random, credit-limited", 20_000, 60, 4, 60, 70, 10);
    cfg.ing_burst = 8'd1;
    random_phase("random, one packet per service", 10_000, 90, 60, 90, 100, 5);
    case_reset_under_traffic();
    begin_test();
    case_refresh_after_loss();
    end_test("lost flow status sent again by the refresh walker");
    begin_test();
    case_no_refresh_when_served();
    end_test("no refresh from queues that are not needy");
    begin_test();
    case_restart();
    end_test("peer restart restarts the totals of its queues");
    begin_test();
    case_flush();
    end_test("unreachable flush charges the dropped packets");
    begin_test();
    case_flush_in_debt();
    end_test("flushed queue without credit drops every packet");
    begin_test();
    case_sent_during_service();
    end_test("flow status during a long service reports the packets ended");
    case_reset_after_restart();

    $display("%0d checks, %0d failures", checks, failures);
    $display("vca: %0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("[%0d] FAIL watchdog expired", cycle);
    $display("vca: %0d passed, %0d failed", tests_passed, tests_failed + 1);
    $finish;
  end

endmodule

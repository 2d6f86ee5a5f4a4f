// Credit balance proof harness

module bvx_formal_vca_balance
  import bvx_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input config_t                 cfg,
  input logic [IQUEUE_W-1:0]     watch,
  input logic [TOTAL_W-1:0]      start_bytes,
  input logic [TOTAL_W-1:0]      start_cells,

  // Buffer manager
  input logic                    enqueue_valid,
  input logic [IQUEUE_W-1:0]     enqueue_queue,
  input logic [PKT_LEN_W-1:0]    enqueue_bytes,
  input logic [CELL_INDEX_W:0]   enqueue_cells,
  input logic [ADAPTER_W-1:0]    enqueue_adapter,
  input logic [LANE_W-1:0]       enqueue_lane,
  input logic                    cell_valid,
  input logic                    cell_ready,
  input logic                    cell_first,
  input logic [IQUEUE_W-1:0]     cell_queue,
  input logic [PKT_LEN_W-1:0]    cell_bytes,
  input logic                    drop_valid,
  input logic [PKT_LEN_W-1:0]    drop_bytes,
  input logic [CELL_INDEX_W:0]   start_cells_count,
  input logic                    done_valid,
  input logic [IQUEUE_W-1:0]     done_queue,
  input logic [BALANCE_W-1:0]    done_bytes,
  input logic [ISLOT_W:0]        done_cells,
  input logic                    done_empty,
  input logic                    topup_take,
  input logic [NUM_ADAPTERS-1:0] flush,

  // Messages and peer restart
  input logic                    grant_valid,
  input logic                    grant_is_grant,
  input logic [ADAPTER_W-1:0]    grant_peer,
  input logic [IQUEUE_W-1:0]     grant_queue,
  input logic [TOTAL_W-1:0]      grant_bytes,
  input logic [TOTAL_W-1:0]      grant_cells,
  input logic                    status_ready,
  input logic                    reset_request,
  input logic [ADAPTER_W-1:0]    reset_adapter
);

  typedef logic signed [BALANCE_W+1:0] budget_t;

  localparam int unsigned AHEAD_LIMIT = 2 ** 22;
  localparam int unsigned BEHIND_LIMIT = 2 ** 23;
  localparam int unsigned SMALLEST_CREDIT = 512;

  // Unit under proof
  bvx_enqueue_if      enqueue (.clk(clk), .rst_n(rst_n));
  bvx_service_done_if service_done (.clk(clk), .rst_n(rst_n));
  bvx_icell_if        cells (.clk(clk), .rst_n(rst_n));
  bvx_token_if        token (.clk(clk), .rst_n(rst_n));
  bvx_topup_if        topup (.clk(clk), .rst_n(rst_n));
  bvx_flush_if        flush_if (.clk(clk), .rst_n(rst_n));
  bvx_peer_reset_if   peer_reset (.clk(clk), .rst_n(rst_n));
  bvx_msg_if          grant_in (.clk(clk), .rst_n(rst_n));
  bvx_msg_if          status_out (.clk(clk), .rst_n(rst_n));
  vca_events_t        events;

  assign enqueue.valid       = enqueue_valid;
  assign enqueue.queue_id    = enqueue_queue;
  assign enqueue.bytes       = enqueue_bytes;
  assign enqueue.cells       = enqueue_cells;
  assign enqueue.dst_adapter = enqueue_adapter;
  assign enqueue.dst_lane    = enqueue_lane;

  assign service_done.valid    = done_valid;
  assign service_done.queue_id = done_queue;
  assign service_done.bytes    = done_bytes;
  assign service_done.cells    = done_cells;
  assign service_done.packets  = '0;
  assign service_done.empty    = done_empty;

  always_comb begin
    cells.valid             = cell_valid;
    cells.ready             = cell_ready;
    cells.info              = '0;
    cells.info.queue_id     = cell_queue;
    cells.info.packet_bytes = cell_bytes;
    cells.info.first        = cell_first;
    cells.data              = '0;
  end

  assign flush_if.flush = flush;

  assign peer_reset.request = reset_request;
  assign peer_reset.adapter = reset_adapter;
  assign peer_reset.open    = '0;

  always_comb begin
    grant_in.valid                    = grant_valid;
    grant_in.message                  = '0;
    grant_in.message.peer             = grant_peer;
    grant_in.message.message.msg_type = grant_is_grant ? MSG_GRANT : MSG_FLOW_STATUS;
    grant_in.message.message.port     = grant_queue[CLASS_W+:FPORT_W];
    grant_in.message.message.tclass   = grant_queue[CLASS_W-1:0];
    grant_in.message.message.total0   = grant_bytes;
    grant_in.message.message.total1   = grant_cells;
  end

  assign status_out.ready = status_ready;

  bvx_vca u_vca (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .enqueue(enqueue),
    .service_done(service_done),
    .cells(cells),
    .token(token),
    .topup(topup),
    .flush(flush_if),
    .peer_reset(peer_reset),
    .grant_in(grant_in),
    .status_out(status_out),
    .events(events)
  );

  // Hold the configuration, the watched queue and the start totals
  logic                started = 1'b0;
  config_t             cfg_last;
  logic [IQUEUE_W-1:0] watch_last;
  logic [TOTAL_W-1:0]  start_bytes_last;
  logic [TOTAL_W-1:0]  start_cells_last;
  logic                reset_request_last;
  logic [ADAPTER_W-1:0] reset_adapter_last;
  logic                reset_done_last;

  always_ff @(posedge clk) begin
    started            <= 1'b1;
    cfg_last           <= cfg;
    watch_last         <= watch;
    start_bytes_last   <= start_bytes;
    start_cells_last   <= start_cells;
    reset_request_last <= reset_request;
    reset_adapter_last <= reset_adapter;
    reset_done_last    <= peer_reset.done;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) begin
      assume (cfg == cfg_last);
      assume (watch == watch_last);
      assume (start_bytes == start_bytes_last);
      assume (start_cells == start_cells_last);
    end
    assume (watch < IQUEUE_W'(NUM_VOQS));
    assume (cfg.max_packet >= PKT_LEN_W'(MIN_PACKET) && cfg.max_packet <= PKT_LEN_W'(MAX_PACKET));
    assume ({1'b0, cfg.vca_balance_limit} >= (BALANCE_W + 1)'(cfg.max_packet) + (BALANCE_W + 1)'(SMALLEST_CREDIT));
  end

  // Follow each token from the ports, and the budget of the watched queue's service
  logic [NUM_IQUEUES-1:0] token_out;
  budget_t                budget;
  logic [BALANCE_W-1:0]   served_bytes;
  logic [ISLOT_W:0]       served_cells;
  logic [TOTAL_W-1:0]     peer_bytes;
  logic [TOTAL_W-1:0]     peer_cells;
  logic                   watch_start;
  logic                   watch_token;
  logic                   watch_topup;
  logic                   watch_done;
  logic                   watch_grant;
  logic                   watch_restart;
  logic [TOTAL_W-1:0]     grant_step_bytes;
  logic [TOTAL_W-1:0]     grant_step_cells;

  assign watch_start   = (cell_valid && cell_ready && cell_first && cell_queue == watch) || drop_valid;
  assign watch_token   = token.valid && token.queue_id == watch;
  assign watch_topup   = topup.valid && topup.queue_id == watch && token_out[watch] && topup_take;
  assign watch_done    = done_valid && done_queue == watch;
  assign watch_grant   = grant_valid && grant_in.ready && grant_is_grant && grant_queue == watch;
  assign watch_restart = u_vca.restart_apply && u_vca.grant_queue_s3 == watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_out    <= '0;
      budget       <= '0;
      served_bytes <= '0;
      served_cells <= '0;
    end else begin
      if (done_valid) token_out[done_queue] <= 1'b0;
      if (token.valid) token_out[token.queue_id] <= 1'b1;
      if (watch_token) begin
        budget       <= budget_t'(token.budget);
        served_bytes <= '0;
        served_cells <= '0;
      end else begin
        budget <= budget + (watch_topup ? budget_t'(topup.bytes) : budget_t'(0))
                  - (watch_start ? budget_t'(drop_valid ? drop_bytes : cell_bytes) : budget_t'(0));
        if (watch_start) begin
          served_bytes <= served_bytes + BALANCE_W'(drop_valid ? drop_bytes : cell_bytes);
          served_cells <= served_cells + (ISLOT_W + 1)'(start_cells_count);
        end
      end
    end
  end

  // Keep the granted totals that the source has taken, in the frame of the peer
  always_ff @(posedge clk) begin
    if (!rst_n || watch_restart) begin
      peer_bytes <= '0;
      peer_cells <= '0;
    end else if (watch_grant) begin
      if (total_ahead(grant_bytes, peer_bytes)) peer_bytes <= grant_bytes;
      if (total_ahead(grant_cells, peer_cells)) peer_cells <= grant_cells;
    end
  end

  assign grant_step_bytes = grant_bytes - peer_bytes;
  assign grant_step_cells = grant_cells - peer_cells;

  // Drive the ports as the buffer manager, the dispatcher and the peer may
  always_comb begin
    if (started && rst_n) begin
      if (enqueue_valid) begin
        assume (enqueue_queue < IQUEUE_W'(NUM_IQUEUES));
        assume (enqueue_bytes >= PKT_LEN_W'(MIN_PACKET) && enqueue_bytes <= cfg.max_packet);
        assume (enqueue_cells != '0 && (32'(enqueue_cells) << 6) <= 32'(enqueue_bytes));
      end

      // A packet starts only in a service of its queue, and on the watched queue only while the
      // budget is positive
      if (cell_valid && cell_ready && cell_first) begin
        assume (cell_queue < IQUEUE_W'(NUM_IQUEUES));
        assume (token_out[cell_queue]);
        assume (cell_bytes >= PKT_LEN_W'(MIN_PACKET) && cell_bytes <= cfg.max_packet);
      end
      if (drop_valid) begin
        assume (flush != '0);
        assume (!(cell_valid && cell_ready && cell_first && cell_queue == watch));
        assume (drop_bytes >= PKT_LEN_W'(MIN_PACKET) && drop_bytes <= cfg.max_packet);
      end
      if (watch_start) begin
        assume (token_out[watch] && budget > 0 && !watch_done);
        assume (start_cells_count != '0
                && (32'(start_cells_count) << 6) <= 32'(drop_valid ? drop_bytes : cell_bytes));
      end

      // A service ends once, reporting what it served
      if (done_valid) begin
        assume (done_queue < IQUEUE_W'(NUM_IQUEUES));
        assume (token_out[done_queue]);
      end
      if (watch_done) begin
        assume (done_bytes == served_bytes && done_cells == served_cells);
      end

      // A peer grants at most 4 MiB ahead of the totals the source holds
      if (grant_valid && grant_is_grant && grant_queue == watch) begin
        assume (grant_step_bytes < TOTAL_W'(AHEAD_LIMIT) || grant_step_bytes >= TOTAL_W'(BEHIND_LIMIT));
        assume (grant_step_cells < TOTAL_W'(AHEAD_LIMIT) || grant_step_cells >= TOTAL_W'(BEHIND_LIMIT));
      end
      if (grant_valid) assume (grant_queue < IQUEUE_W'(NUM_VOQS));

      // A restart request holds its adapter until done
      if (reset_request_last && !reset_done_last) begin
        assume (reset_request && reset_adapter == reset_adapter_last);
      end
    end
  end

  // Mirror the balance bound of the checker for the watched queue
  function automatic logic balance_bounded(logic [TOTAL_W-1:0] balance, logic overdrawn);
    logic signed [TOTAL_W:0] value;
    value = $signed({balance[TOTAL_W-1], balance});
    balance_bounded = (overdrawn || (value > -$signed({1'b0, TOTAL_W'(cfg.max_packet)})))
                      && (value <= $signed({1'b0, TOTAL_W'(cfg.vca_balance_limit)}));
  endfunction

  logic relaxed;
  logic charge_now;
  logic enqueue_check;
  logic done_check;
  logic grant_check;
  logic overdrawn;

  assign charge_now    = u_vca.dequeue_valid_s3 && u_vca.dequeue_charge_s3 && u_vca.dequeue_queue_s3 == watch;
  assign enqueue_check = u_vca.enqueue_valid_s3 && u_vca.enqueue_queue_s3 == watch;
  assign done_check    = u_vca.done_valid_s3 && u_vca.done_queue_s3 == watch;
  assign grant_check   = u_vca.grant_valid_s3 && u_vca.grant_queue_s3 == watch;
  assign overdrawn     = relaxed || watch_restart || charge_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      relaxed <= 1'b0;
    end else begin
      if (done_check && balance_bounded(u_vca.done_balance, 1'b0)) relaxed <= 1'b0;
      if (enqueue_check && u_vca.token_held[watch] && balance_bounded(u_vca.enqueue_balance, 1'b0)) relaxed <= 1'b0;
      if (grant_check && u_vca.token_held[watch] && balance_bounded(u_vca.grant_balance, 1'b0)) relaxed <= 1'b0;
      if (watch_restart || charge_now) relaxed <= 1'b1;
      if (watch_token && token.budget == '1) relaxed <= 1'b1;
    end
  end

  // Granted minus consumed stays within minus one maximum packet and the balance limit
  always_comb begin
    if (started && rst_n) begin
      if (enqueue_check) assert (balance_bounded(u_vca.enqueue_balance, overdrawn));
      if (done_check) assert (balance_bounded(u_vca.done_balance, overdrawn));
      if (grant_check) assert (balance_bounded(u_vca.grant_balance, overdrawn));
      if (watch_token) assert (!token_out[watch]);
    end
  end

`ifdef BALANCE_INDUCTION
  // Keep flush and peer restart out of the induction, which the bounded task covers
  always_comb begin
    if (started && rst_n) begin
      assume (flush == '0);
      assume (!drop_valid);
      assume (!reset_request);
    end
  end

  // Read the watched entry of each table model
  logic [2*TOTAL_W-1:0] credit_entry;
  logic [TOTAL_W-1:0]   dequeued_entry;
  logic [2*TOTAL_W+15:0] sent_entry;
  logic [2*TOTAL_W-1:0] granted_entry;
  logic [TOTAL_W-1:0]   credit_now;
  logic [TOTAL_W-1:0]   echo_now;
  logic [TOTAL_W-1:0]   sent_bytes_now;
  logic [TOTAL_W-1:0]   sent_cells_now;
  logic [TOTAL_W-1:0]   granted_bytes_now;
  logic [TOTAL_W-1:0]   granted_cells_now;

  assign credit_entry      = u_vca.u_credit.written ? u_vca.u_credit.watched : u_vca.u_credit.start_value;
  assign dequeued_entry    = u_vca.u_dequeued.written ? u_vca.u_dequeued.watched : u_vca.u_dequeued.start_value;
  assign sent_entry        = u_vca.u_sent.written ? u_vca.u_sent.watched : u_vca.u_sent.start_value;
  assign granted_entry     = u_vca.u_granted.written ? u_vca.u_granted.watched : u_vca.u_granted.start_value;
  assign credit_now        = credit_entry[TOTAL_W-1:0];
  assign echo_now          = credit_entry[2*TOTAL_W-1:TOTAL_W];
  assign sent_bytes_now    = sent_entry[TOTAL_W+15:16];
  assign sent_cells_now    = sent_entry[2*TOTAL_W+15:TOTAL_W+16];
  assign granted_cells_now = granted_entry[TOTAL_W-1:0];
  assign granted_bytes_now = granted_entry[2*TOTAL_W-1:TOTAL_W];

  // Add the packet starts of the watched queue still in the dequeue lane
  logic [TOTAL_W-1:0] dequeued_true;

  always_comb begin
    dequeued_true = dequeued_entry;
    if (u_vca.dequeue_valid_s0 && u_vca.dequeue_queue_s0 == watch) dequeued_true += u_vca.dequeue_bytes_s0;
    if (u_vca.dequeue_valid_s1 && u_vca.dequeue_queue_s1 == watch) dequeued_true += u_vca.dequeue_bytes_s1;
    if (u_vca.dequeue_valid_s2 && u_vca.dequeue_queue_s2 == watch) dequeued_true += u_vca.dequeue_bytes_s2;
    if (u_vca.dequeue_valid_s3 && u_vca.dequeue_queue_s3 == watch) dequeued_true = u_vca.dequeue_total_s3
        + (dequeued_true - dequeued_entry);
  end

  // Apply the grants of the watched queue still in the grant lane
  function automatic logic [TOTAL_W-1:0] taken(logic [TOTAL_W-1:0] total, logic [TOTAL_W-1:0] held);
    taken = total_ahead(total, held) ? total : held;
  endfunction

  // Check that each step stays within the limit of the peer, as the input assumption does
  function automatic logic step_bounded(logic [TOTAL_W-1:0] total, logic [TOTAL_W-1:0] held);
    step_bounded = !total_ahead(total, held) || (total - held < TOTAL_W'(AHEAD_LIMIT));
  endfunction

  logic [TOTAL_W-1:0] granted_bytes_true;
  logic [TOTAL_W-1:0] granted_cells_true;
  logic               grant_steps_bounded;

  always_comb begin
    granted_bytes_true  = granted_bytes_now;
    granted_cells_true  = granted_cells_now;
    grant_steps_bounded = 1'b1;
    if (u_vca.grant_valid_s3 && !u_vca.grant_stale_s3 && u_vca.grant_queue_s3 == watch) begin
      grant_steps_bounded &= step_bounded(u_vca.grant_granted_s3.bytes, granted_bytes_true)
                             && step_bounded(u_vca.grant_granted_s3.cells, granted_cells_true);
      granted_bytes_true = u_vca.grant_granted_s3.bytes;
      granted_cells_true = u_vca.grant_granted_s3.cells;
    end
    if (u_vca.grant_valid_s2 && u_vca.grant_queue_s2 == watch) begin
      grant_steps_bounded &= step_bounded(u_vca.grant_total_s2.bytes, granted_bytes_true)
                             && step_bounded(u_vca.grant_total_s2.cells, granted_cells_true);
      granted_bytes_true = taken(u_vca.grant_total_s2.bytes, granted_bytes_true);
      granted_cells_true = taken(u_vca.grant_total_s2.cells, granted_cells_true);
    end
    if (u_vca.grant_valid_s1 && u_vca.grant_queue_s1 == watch) begin
      grant_steps_bounded &= step_bounded(u_vca.grant_total_s1.bytes, granted_bytes_true)
                             && step_bounded(u_vca.grant_total_s1.cells, granted_cells_true);
      granted_bytes_true = taken(u_vca.grant_total_s1.bytes, granted_bytes_true);
      granted_cells_true = taken(u_vca.grant_total_s1.cells, granted_cells_true);
    end
    if (u_vca.grant_valid_s0 && u_vca.grant_queue_s0 == watch) begin
      grant_steps_bounded &= step_bounded(u_vca.grant_total_s0.bytes, granted_bytes_true)
                             && step_bounded(u_vca.grant_total_s0.cells, granted_cells_true);
      granted_bytes_true = taken(u_vca.grant_total_s0.bytes, granted_bytes_true);
      granted_cells_true = taken(u_vca.grant_total_s0.cells, granted_cells_true);
    end
  end

  // Echo no more cells than a queue can hold beyond those sent
  always_comb begin
    if (started && rst_n && grant_valid && grant_is_grant && grant_queue == watch
        && total_ahead(grant_cells + start_cells, sent_cells_now)) begin
      assume (grant_cells + start_cells - sent_cells_now <= TOTAL_W'(ING_SLOTS));
    end
  end

  // Find the token of the watched queue
  logic token_home;
  logic token_pending;
  logic token_issue;
  logic token_leaving;
  logic token_done;
  logic [3:0] token_places;

  assign token_home    = u_vca.token_held[watch];
  assign token_pending = u_vca.u_token_pending.pending[watch];
  assign token_issue   = (u_vca.token_valid_i1 && u_vca.token_queue_i1 == watch)
                         || (u_vca.token_valid_i2 && u_vca.token_queue_i2 == watch)
                         || (u_vca.token_valid_i3 && u_vca.token_queue_i3 == watch);
  assign token_leaving = u_vca.token_out_valid && u_vca.token_out_queue == watch;
  assign token_done    = (u_vca.done_valid_s0 && u_vca.done_queue_s0 == watch)
                         || (u_vca.done_valid_s1 && u_vca.done_queue_s1 == watch)
                         || (u_vca.done_valid_s2 && u_vca.done_queue_s2 == watch)
                         || (u_vca.done_valid_s3 && u_vca.done_queue_s3 == watch);
  assign token_places  = 4'(token_home) + 4'(token_pending) + 4'(u_vca.token_valid_i1 && u_vca.token_queue_i1 == watch)
                         + 4'(u_vca.token_valid_i2 && u_vca.token_queue_i2 == watch)
                         + 4'(u_vca.token_valid_i3 && u_vca.token_queue_i3 == watch)
                         + 4'(token_leaving) + 4'(token_out[watch])
                         + 4'(u_vca.done_valid_s0 && u_vca.done_queue_s0 == watch)
                         + 4'(u_vca.done_valid_s1 && u_vca.done_queue_s1 == watch)
                         + 4'(u_vca.done_valid_s2 && u_vca.done_queue_s2 == watch)
                         + 4'(u_vca.done_valid_s3 && u_vca.done_queue_s3 == watch);

  // Sum the top-ups of the watched queue on their way out
  logic signed [BALANCE_W+3:0] topup_flight;

  always_comb begin
    topup_flight = '0;
    if (u_vca.topup_valid_s4 && u_vca.topup_queue_s4 == watch) begin
      topup_flight += $signed({3'b0, BALANCE_W'(u_vca.topup_after_s4 - u_vca.topup_before_s4)});
    end
    if (u_vca.topup_out_valid && u_vca.topup_out_queue == watch) begin
      topup_flight += $signed({3'b0, u_vca.topup_out_bytes});
    end
  end

  // Take the smaller of the credit and the echo beyond the sent totals, as signed values
  function automatic logic signed [BALANCE_W+3:0] allowance(logic [TOTAL_W-1:0] credit, logic [TOTAL_W-1:0] charged,
                                                           logic [TOTAL_W-1:0] echo, logic [TOTAL_W-1:0] started);
    logic [TOTAL_W-1:0]          balance;
    logic [TOTAL_W-1:0]          lead;
    logic signed [BALANCE_W+3:0] balance_value;
    logic signed [BALANCE_W+3:0] cap_value;
    balance       = credit - charged;
    lead          = echo - started;
    balance_value = (BALANCE_W + 4)'($signed(balance));
    cap_value     = (BALANCE_W + 4)'($signed({lead, 6'd0}));
    allowance     = (balance_value < cap_value) ? balance_value : cap_value;
  endfunction

  logic [TOTAL_W-1:0]          balance_true;
  logic signed [TOTAL_W:0]     balance_value;
  logic [TOTAL_W-1:0]          echo_lead;
  logic signed [BALANCE_W+3:0] allowance_left;
  logic [TOTAL_W-1:0]          served_true;

  assign balance_true   = credit_now - dequeued_true;
  assign balance_value  = $signed({balance_true[TOTAL_W-1], balance_true});
  assign echo_lead      = echo_now - sent_cells_now;
  assign served_true    = dequeued_true - sent_bytes_now;
  assign allowance_left = allowance(credit_now, sent_bytes_now, echo_now, sent_cells_now)
                          - $signed({3'b0, served_bytes});

  // Table reads follow the lane that asked for them
  always_comb begin
    if (started && rst_n) begin
      assert (u_vca.u_enqueued.g_reader[0].queue_s0 == u_vca.enqueue_queue_s0);
      if (u_vca.enqueue_valid_s1) assert (u_vca.u_enqueued.g_reader[0].queue_s1 == u_vca.enqueue_queue_s1);
      if (u_vca.enqueue_valid_s2) assert (u_vca.u_enqueued.g_reader[0].queue_s2 == u_vca.enqueue_queue_s2);
      if (u_vca.enqueue_valid_s3) assert (u_vca.u_enqueued.g_reader[0].queue_s3 == u_vca.enqueue_queue_s3);
      assert (u_vca.u_enqueued.g_reader[1].queue_s0 == u_vca.done_queue_s0);
      if (u_vca.done_valid_s1) assert (u_vca.u_enqueued.g_reader[1].queue_s1 == u_vca.done_queue_s1);
      if (u_vca.done_valid_s2) assert (u_vca.u_enqueued.g_reader[1].queue_s2 == u_vca.done_queue_s2);
      if (u_vca.done_valid_s3) assert (u_vca.u_enqueued.g_reader[1].queue_s3 == u_vca.done_queue_s3);
      assert (u_vca.u_enqueued.g_reader[2].queue_s0 == u_vca.grant_queue_s0);
      if ((u_vca.grant_valid_s1 || u_vca.age_valid_s1)) assert (u_vca.u_enqueued.g_reader[2].queue_s1 == u_vca.grant_queue_s1);
      if ((u_vca.grant_valid_s2 || u_vca.age_valid_s2)) assert (u_vca.u_enqueued.g_reader[2].queue_s2 == u_vca.grant_queue_s2);
      if ((u_vca.grant_valid_s3 || u_vca.age_valid_s3)) assert (u_vca.u_enqueued.g_reader[2].queue_s3 == u_vca.grant_queue_s3);
      assert (u_vca.u_enqueued.g_reader[3].queue_s0 == u_vca.status_queue_i1);
      if (u_vca.status_valid_i2) assert (u_vca.u_enqueued.g_reader[3].queue_s1 == u_vca.status_queue_i2);
      if (u_vca.status_valid_i3) assert (u_vca.u_enqueued.g_reader[3].queue_s2 == u_vca.status_queue_i3);
      assert (u_vca.u_enqueued.g_reader[4].queue_s0 == u_vca.walk_queue_s0);
      if (u_vca.walk_valid_s1) assert (u_vca.u_enqueued.g_reader[4].queue_s1 == u_vca.walk_queue_s1);
      if (u_vca.walk_valid_s2) assert (u_vca.u_enqueued.g_reader[4].queue_s2 == u_vca.walk_queue_s2);
      if (u_vca.walk_valid_s3) assert (u_vca.u_enqueued.g_reader[4].queue_s3 == u_vca.walk_queue_s3);
      assert (u_vca.u_enqueued.g_reader[5].queue_s0 == u_vca.token_queue_i1);
      if (u_vca.token_valid_i2) assert (u_vca.u_enqueued.g_reader[5].queue_s1 == u_vca.token_queue_i2);
      if (u_vca.token_valid_i3) assert (u_vca.u_enqueued.g_reader[5].queue_s2 == u_vca.token_queue_i3);
      assert (u_vca.u_sent.g_reader[0].queue_s0 == u_vca.done_queue_s0);
      if (u_vca.done_valid_s1) assert (u_vca.u_sent.g_reader[0].queue_s1 == u_vca.done_queue_s1);
      if (u_vca.done_valid_s2) assert (u_vca.u_sent.g_reader[0].queue_s2 == u_vca.done_queue_s2);
      if (u_vca.done_valid_s3) assert (u_vca.u_sent.g_reader[0].queue_s3 == u_vca.done_queue_s3);
      assert (u_vca.u_sent.g_reader[1].queue_s0 == u_vca.grant_queue_s0);
      if ((u_vca.grant_valid_s1 || u_vca.age_valid_s1)) assert (u_vca.u_sent.g_reader[1].queue_s1 == u_vca.grant_queue_s1);
      if ((u_vca.grant_valid_s2 || u_vca.age_valid_s2)) assert (u_vca.u_sent.g_reader[1].queue_s2 == u_vca.grant_queue_s2);
      if ((u_vca.grant_valid_s3 || u_vca.age_valid_s3)) assert (u_vca.u_sent.g_reader[1].queue_s3 == u_vca.grant_queue_s3);
      assert (u_vca.u_sent.g_reader[2].queue_s0 == u_vca.status_queue_i1);
      if (u_vca.status_valid_i2) assert (u_vca.u_sent.g_reader[2].queue_s1 == u_vca.status_queue_i2);
      if (u_vca.status_valid_i3) assert (u_vca.u_sent.g_reader[2].queue_s2 == u_vca.status_queue_i3);
      assert (u_vca.u_sent.g_reader[3].queue_s0 == u_vca.walk_queue_s0);
      if (u_vca.walk_valid_s1) assert (u_vca.u_sent.g_reader[3].queue_s1 == u_vca.walk_queue_s1);
      if (u_vca.walk_valid_s2) assert (u_vca.u_sent.g_reader[3].queue_s2 == u_vca.walk_queue_s2);
      if (u_vca.walk_valid_s3) assert (u_vca.u_sent.g_reader[3].queue_s3 == u_vca.walk_queue_s3);
      assert (u_vca.u_sent.g_reader[4].queue_s0 == u_vca.enqueue_queue_s0);
      if (u_vca.enqueue_valid_s1) assert (u_vca.u_sent.g_reader[4].queue_s1 == u_vca.enqueue_queue_s1);
      if (u_vca.enqueue_valid_s2) assert (u_vca.u_sent.g_reader[4].queue_s2 == u_vca.enqueue_queue_s2);
      if (u_vca.enqueue_valid_s3) assert (u_vca.u_sent.g_reader[4].queue_s3 == u_vca.enqueue_queue_s3);
      assert (u_vca.u_sent.g_reader[5].queue_s0 == u_vca.token_queue_i1);
      if (u_vca.token_valid_i2) assert (u_vca.u_sent.g_reader[5].queue_s1 == u_vca.token_queue_i2);
      if (u_vca.token_valid_i3) assert (u_vca.u_sent.g_reader[5].queue_s2 == u_vca.token_queue_i3);
      assert (u_vca.u_dequeued.g_reader[0].queue_s0 == u_vca.dequeue_queue_s0);
      if (u_vca.dequeue_valid_s1) assert (u_vca.u_dequeued.g_reader[0].queue_s1 == u_vca.dequeue_queue_s1);
      if (u_vca.dequeue_valid_s2) assert (u_vca.u_dequeued.g_reader[0].queue_s2 == u_vca.dequeue_queue_s2);
      if (u_vca.dequeue_valid_s3) assert (u_vca.u_dequeued.g_reader[0].queue_s3 == u_vca.dequeue_queue_s3);
      assert (u_vca.u_dequeued.g_reader[1].queue_s0 == u_vca.enqueue_queue_s0);
      if (u_vca.enqueue_valid_s1) assert (u_vca.u_dequeued.g_reader[1].queue_s1 == u_vca.enqueue_queue_s1);
      if (u_vca.enqueue_valid_s2) assert (u_vca.u_dequeued.g_reader[1].queue_s2 == u_vca.enqueue_queue_s2);
      if (u_vca.enqueue_valid_s3) assert (u_vca.u_dequeued.g_reader[1].queue_s3 == u_vca.enqueue_queue_s3);
      assert (u_vca.u_dequeued.g_reader[2].queue_s0 == u_vca.done_queue_s0);
      if (u_vca.done_valid_s1) assert (u_vca.u_dequeued.g_reader[2].queue_s1 == u_vca.done_queue_s1);
      if (u_vca.done_valid_s2) assert (u_vca.u_dequeued.g_reader[2].queue_s2 == u_vca.done_queue_s2);
      if (u_vca.done_valid_s3) assert (u_vca.u_dequeued.g_reader[2].queue_s3 == u_vca.done_queue_s3);
      assert (u_vca.u_dequeued.g_reader[3].queue_s0 == u_vca.grant_queue_s0);
      if ((u_vca.grant_valid_s1 || u_vca.age_valid_s1)) assert (u_vca.u_dequeued.g_reader[3].queue_s1 == u_vca.grant_queue_s1);
      if ((u_vca.grant_valid_s2 || u_vca.age_valid_s2)) assert (u_vca.u_dequeued.g_reader[3].queue_s2 == u_vca.grant_queue_s2);
      if ((u_vca.grant_valid_s3 || u_vca.age_valid_s3)) assert (u_vca.u_dequeued.g_reader[3].queue_s3 == u_vca.grant_queue_s3);
      assert (u_vca.u_dequeued.g_reader[4].queue_s0 == u_vca.token_queue_i1);
      if (u_vca.token_valid_i2) assert (u_vca.u_dequeued.g_reader[4].queue_s1 == u_vca.token_queue_i2);
      if (u_vca.token_valid_i3) assert (u_vca.u_dequeued.g_reader[4].queue_s2 == u_vca.token_queue_i3);
      assert (u_vca.u_dequeued.g_reader[5].queue_s0 == u_vca.walk_queue_s0);
      if (u_vca.walk_valid_s1) assert (u_vca.u_dequeued.g_reader[5].queue_s1 == u_vca.walk_queue_s1);
      if (u_vca.walk_valid_s2) assert (u_vca.u_dequeued.g_reader[5].queue_s2 == u_vca.walk_queue_s2);
      if (u_vca.walk_valid_s3) assert (u_vca.u_dequeued.g_reader[5].queue_s3 == u_vca.walk_queue_s3);
      assert (u_vca.u_granted.g_reader[0].queue_s0 == u_vca.grant_queue_s0);
      if ((u_vca.grant_valid_s1 || u_vca.age_valid_s1)) assert (u_vca.u_granted.g_reader[0].queue_s1 == u_vca.grant_queue_s1);
      if ((u_vca.grant_valid_s2 || u_vca.age_valid_s2)) assert (u_vca.u_granted.g_reader[0].queue_s2 == u_vca.grant_queue_s2);
      if ((u_vca.grant_valid_s3 || u_vca.age_valid_s3)) assert (u_vca.u_granted.g_reader[0].queue_s3 == u_vca.grant_queue_s3);
      assert (u_vca.u_granted.g_reader[1].queue_s0 == u_vca.status_queue_i1);
      if (u_vca.status_valid_i2) assert (u_vca.u_granted.g_reader[1].queue_s1 == u_vca.status_queue_i2);
      if (u_vca.status_valid_i3) assert (u_vca.u_granted.g_reader[1].queue_s2 == u_vca.status_queue_i3);
      assert (u_vca.u_credit.g_reader[0].queue_s0 == u_vca.grant_queue_s0);
      if ((u_vca.grant_valid_s1 || u_vca.age_valid_s1)) assert (u_vca.u_credit.g_reader[0].queue_s1 == u_vca.grant_queue_s1);
      if ((u_vca.grant_valid_s2 || u_vca.age_valid_s2)) assert (u_vca.u_credit.g_reader[0].queue_s2 == u_vca.grant_queue_s2);
      if ((u_vca.grant_valid_s3 || u_vca.age_valid_s3)) assert (u_vca.u_credit.g_reader[0].queue_s3 == u_vca.grant_queue_s3);
      assert (u_vca.u_credit.g_reader[1].queue_s0 == u_vca.enqueue_queue_s0);
      if (u_vca.enqueue_valid_s1) assert (u_vca.u_credit.g_reader[1].queue_s1 == u_vca.enqueue_queue_s1);
      if (u_vca.enqueue_valid_s2) assert (u_vca.u_credit.g_reader[1].queue_s2 == u_vca.enqueue_queue_s2);
      if (u_vca.enqueue_valid_s3) assert (u_vca.u_credit.g_reader[1].queue_s3 == u_vca.enqueue_queue_s3);
      assert (u_vca.u_credit.g_reader[2].queue_s0 == u_vca.done_queue_s0);
      if (u_vca.done_valid_s1) assert (u_vca.u_credit.g_reader[2].queue_s1 == u_vca.done_queue_s1);
      if (u_vca.done_valid_s2) assert (u_vca.u_credit.g_reader[2].queue_s2 == u_vca.done_queue_s2);
      if (u_vca.done_valid_s3) assert (u_vca.u_credit.g_reader[2].queue_s3 == u_vca.done_queue_s3);
      assert (u_vca.u_credit.g_reader[3].queue_s0 == u_vca.token_queue_i1);
      if (u_vca.token_valid_i2) assert (u_vca.u_credit.g_reader[3].queue_s1 == u_vca.token_queue_i2);
      if (u_vca.token_valid_i3) assert (u_vca.u_credit.g_reader[3].queue_s2 == u_vca.token_queue_i3);
      assert (u_vca.u_credit.g_reader[4].queue_s0 == u_vca.status_queue_i1);
      if (u_vca.status_valid_i2) assert (u_vca.u_credit.g_reader[4].queue_s1 == u_vca.status_queue_i2);
      if (u_vca.status_valid_i3) assert (u_vca.u_credit.g_reader[4].queue_s2 == u_vca.status_queue_i3);
      assert (u_vca.u_credit.g_reader[5].queue_s0 == u_vca.walk_queue_s0);
      if (u_vca.walk_valid_s1) assert (u_vca.u_credit.g_reader[5].queue_s1 == u_vca.walk_queue_s1);
      if (u_vca.walk_valid_s2) assert (u_vca.u_credit.g_reader[5].queue_s2 == u_vca.walk_queue_s2);
      if (u_vca.walk_valid_s3) assert (u_vca.u_credit.g_reader[5].queue_s3 == u_vca.walk_queue_s3);
    end
  end

  function automatic logic packet_size(logic [TOTAL_W-1:0] bytes);
    packet_size = (bytes >= TOTAL_W'(MIN_PACKET)) && (bytes <= TOTAL_W'(cfg.max_packet));
  endfunction

  // The echo leads the sent cells by at most a full buffer and trails them by at most one service
  function automatic logic echo_range(logic [TOTAL_W-1:0] lead);
    echo_range = ($signed(lead) >= -$signed(TOTAL_W'(2 ** 15))) && ($signed(lead) <= $signed(TOTAL_W'(ING_SLOTS)));
  endfunction

  // Find the packet starts of the watched queue in the dequeue lane
  logic [3:0] start_stages;

  assign start_stages = {u_vca.dequeue_valid_s3 && u_vca.dequeue_queue_s3 == watch,
                         u_vca.dequeue_valid_s2 && u_vca.dequeue_queue_s2 == watch,
                         u_vca.dequeue_valid_s1 && u_vca.dequeue_queue_s1 == watch,
                         u_vca.dequeue_valid_s0 && u_vca.dequeue_queue_s0 == watch};

  // Leave out the starts still in the dequeue lane, which the lanes do not see yet
  logic [TOTAL_W-1:0]      written_balance;
  logic signed [TOTAL_W:0] written_value;

  assign written_balance = credit_now - dequeued_entry;
  assign written_value   = $signed({written_balance[TOTAL_W-1], written_balance});

  // Strengthening invariants
  always_comb begin
    if (started && rst_n) begin
      if (token_home || token_pending || token_issue || token_leaving) assert (start_stages == '0);
      assert (!(u_vca.grant_valid_s0 && u_vca.age_valid_s0) && !(u_vca.grant_valid_s1 && u_vca.age_valid_s1));
      assert (!(u_vca.grant_valid_s2 && u_vca.age_valid_s2) && !(u_vca.grant_valid_s3 && u_vca.age_valid_s3));
      if (u_vca.done_valid_s0 && u_vca.done_queue_s0 == watch) assert (start_stages[0] == 1'b0);
      if (u_vca.done_valid_s1 && u_vca.done_queue_s1 == watch) assert (start_stages[1:0] == '0);
      if (u_vca.done_valid_s2 && u_vca.done_queue_s2 == watch) assert (start_stages[2:0] == '0);
      if (u_vca.done_valid_s3 && u_vca.done_queue_s3 == watch) assert (start_stages == '0);
      if (start_stages[0]) assert (!u_vca.dequeue_charge_s0 && packet_size(u_vca.dequeue_bytes_s0));
      if (start_stages[1]) assert (!u_vca.dequeue_charge_s1 && packet_size(u_vca.dequeue_bytes_s1));
      if (start_stages[2]) assert (!u_vca.dequeue_charge_s2 && packet_size(u_vca.dequeue_bytes_s2));
      if (start_stages[3]) assert (!u_vca.dequeue_charge_s3 && packet_size(u_vca.dequeue_total_s3 - dequeued_entry));
      assert (!u_vca.restart_active);
      assert (!u_vca.walk_restarting_s1 && !u_vca.walk_restarting_s2 && !u_vca.walk_restarting_s3);
      for (int entry = 0; entry < 3; entry++) begin
        if (((entry + 3 - int'(u_vca.u_age_fifo.read_index)) % 3) < int'(u_vca.u_age_fifo.count)) begin
          assert (u_vca.u_age_fifo.entries[entry][IQUEUE_W+:2] == 2'd0);
        end
      end
      assert (u_vca.u_age_fifo.count <= 2'd3 && u_vca.u_age_fifo.read_index <= 2'd2);
      assert (int'(u_vca.u_age_fifo.write_index) == (int'(u_vca.u_age_fifo.read_index) + int'(u_vca.u_age_fifo.count)) % 3);
      if (u_vca.age_valid_s0) assert (u_vca.age_kind_s0 == 2'd0);
      if (u_vca.age_valid_s1) assert (u_vca.age_kind_s1 == 2'd0);
      if (u_vca.age_valid_s2) assert (u_vca.age_kind_s2 == 2'd0);
      if (u_vca.age_valid_s3) assert (u_vca.age_kind_s3 == 2'd0);
      if (u_vca.u_token_pending.group_valid) begin
        assert (u_vca.u_token_pending.group_selected == 2'(1 << u_vca.u_token_pending.group_chosen));
      end
      assert (token_places == 4'd1);
      assert (u_vca.table_init_done == '0 || u_vca.table_init_done == '1);
      if (!u_vca.running) begin
        assert (token_home && !u_vca.token_out_valid && !u_vca.u_token_pending.group_valid);
        assert (!u_vca.enqueue_valid_s0 && !u_vca.enqueue_valid_s1 && !u_vca.enqueue_valid_s2 && !u_vca.enqueue_valid_s3);
        assert (!u_vca.done_valid_s0 && !u_vca.done_valid_s1 && !u_vca.done_valid_s2 && !u_vca.done_valid_s3);
        assert (!u_vca.grant_valid_s0 && !u_vca.grant_valid_s1 && !u_vca.grant_valid_s2 && !u_vca.grant_valid_s3);
        assert (!u_vca.age_valid_s0 && !u_vca.age_valid_s1 && !u_vca.age_valid_s2 && !u_vca.age_valid_s3);
        assert (!u_vca.dequeue_valid_s0 && !u_vca.dequeue_valid_s1 && !u_vca.dequeue_valid_s2 && !u_vca.dequeue_valid_s3);
        assert (!u_vca.walk_valid_s0 && !u_vca.walk_valid_s1 && !u_vca.walk_valid_s2 && !u_vca.walk_valid_s3);
        assert (!u_vca.token_valid_i1 && !u_vca.token_valid_i2 && !u_vca.token_valid_i3);
        assert (!u_vca.topup_valid_s4 && !u_vca.topup_out_valid && !u_vca.charge_valid);
      end
      if (u_vca.enqueue_queue_s3 < IQUEUE_W'(NUM_IQUEUES)) assert (u_vca.enqueue_held == u_vca.token_held[u_vca.enqueue_queue_s3]);
      if (u_vca.grant_queue_s3 < IQUEUE_W'(NUM_IQUEUES)) assert (u_vca.grant_held == u_vca.token_held[u_vca.grant_queue_s3]);
      if (u_vca.walk_queue_s3 < IQUEUE_W'(NUM_IQUEUES)) assert (u_vca.walk_held == u_vca.token_held[u_vca.walk_queue_s3]);
      assert (u_vca.token_issued[watch] == (token_leaving || token_out[watch] || token_done));
      assert (!(u_vca.charge_valid && u_vca.charge_queue == watch));
      assert (granted_bytes_true == peer_bytes && granted_cells_true == peer_cells);
      assert (grant_steps_bounded);
      if (u_vca.age_apply && u_vca.grant_queue_s3 == watch) assert (token_home);
      assert (echo_now - granted_cells_now == start_cells);
      if (u_vca.grant_valid_s3 && u_vca.grant_queue_s3 == watch) begin
        assert (u_vca.grant_echo_s3 - u_vca.grant_granted_s3.cells == start_cells);
        if (!u_vca.grant_stale_s3) assert (echo_range(u_vca.grant_echo_s3 - sent_cells_now));
      end
      assert (echo_range(peer_cells + start_cells - sent_cells_now));
      assert (echo_range(echo_lead));
      if (token_done && !(u_vca.done_valid_s3 && u_vca.done_queue_s3 == watch)) begin
        assert (echo_lead != '0 && echo_lead <= TOTAL_W'(ING_SLOTS));
      end
      assert (balance_value > -$signed({1'b0, TOTAL_W'(cfg.max_packet)}));
      assert (balance_value <= $signed({1'b0, TOTAL_W'(cfg.vca_balance_limit)}));
      assert (written_value <= $signed({1'b0, TOTAL_W'(cfg.vca_balance_limit)}));
      if (token_home || token_pending || token_issue || token_leaving) assert (served_true == '0);
      if (u_vca.done_valid_s0 && u_vca.done_queue_s0 == watch) assert (served_true == TOTAL_W'(u_vca.done_bytes_s0));
      if (u_vca.done_valid_s1 && u_vca.done_queue_s1 == watch) assert (served_true == TOTAL_W'(u_vca.done_bytes_s1));
      if (u_vca.done_valid_s2 && u_vca.done_queue_s2 == watch) assert (served_true == TOTAL_W'(u_vca.done_bytes_s2));
      if (u_vca.done_valid_s3 && u_vca.done_queue_s3 == watch) assert (dequeued_true == u_vca.done_sent_s3.bytes);
      if (token_out[watch]) begin
        assert (served_true == TOTAL_W'(served_bytes));
        assert (budget > -$signed((BALANCE_W + 2)'(cfg.max_packet)));
        assert (budget + topup_flight <= allowance_left);
        assert (echo_lead != '0 && echo_lead <= TOTAL_W'(ING_SLOTS));
      end
      if (token_leaving) begin
        assert (u_vca.token_out_budget != '0);
        assert ($signed({3'b0, u_vca.token_out_budget}) + topup_flight
                <= allowance(credit_now, sent_bytes_now, echo_now, sent_cells_now));
        assert (echo_lead != '0 && echo_lead <= TOTAL_W'(ING_SLOTS));
      end
    end
  end
`endif

  // Reach aging, a clamp, a top-up, a restart and a start across the wrap of the totals
  logic wrapped;

  always_ff @(posedge clk) begin
    if (!rst_n) wrapped <= 1'b0;
    else if (u_vca.dequeue_valid_s3 && u_vca.dequeue_queue_s3 == watch
             && u_vca.dequeue_total_s3 < start_bytes) wrapped <= 1'b1;
  end

  always_comb begin
    if (started && rst_n) begin
      cover (u_vca.age_apply && u_vca.grant_queue_s3 == watch);
      cover (grant_check && u_vca.grant_clamped_s3);
      cover (watch_topup);
      cover (watch_restart);
      cover (done_check && wrapped && !balance_bounded(u_vca.done_balance, 1'b0));
    end
  end

endmodule

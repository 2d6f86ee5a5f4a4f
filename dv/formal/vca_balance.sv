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

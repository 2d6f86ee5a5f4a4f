// VOQ credit accounting

module bvx_vca
  import bvx_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  config_t              cfg,
  bvx_enqueue_if.sink          enqueue,
  bvx_service_done_if.sink     service_done,
  bvx_icell_if.monitor         cells,
  bvx_token_if.source          token,
  bvx_topup_if.source          topup,
  bvx_flush_if.queue           flush,
  bvx_peer_reset_if.unit       peer_reset,
  bvx_msg_if.sink              grant_in,
  bvx_msg_if.source            status_out,
  output vca_events_t          events
);

  typedef logic [TOTAL_W-1:0] total_t;

  // Readers of each table copy
  localparam int unsigned QUEUED_ENQUEUE = 0;
  localparam int unsigned QUEUED_DONE = 1;
  localparam int unsigned QUEUED_GRANT = 2;
  localparam int unsigned QUEUED_STATUS = 3;
  localparam int unsigned QUEUED_WALK = 4;
  localparam int unsigned QUEUED_TOKEN = 5;
  localparam int unsigned INFO_ENQUEUE = QUEUED_ENQUEUE;
  localparam int unsigned INFO_STATUS = QUEUED_STATUS;
  localparam int unsigned INFO_WALK = QUEUED_WALK;
  localparam int unsigned INFO_TOKEN = QUEUED_TOKEN;
  localparam int unsigned SENT_DONE = 0;
  localparam int unsigned SENT_GRANT = 1;
  localparam int unsigned SENT_STATUS = 2;
  localparam int unsigned SENT_WALK = 3;
  localparam int unsigned SENT_ENQUEUE = 4;
  localparam int unsigned SENT_TOKEN = 5;
  localparam int unsigned IDLE_WALK = SENT_WALK;
  localparam int unsigned IDLE_GRANT = SENT_GRANT;
  localparam int unsigned DEQUEUED_DEQUEUE = 0;
  localparam int unsigned DEQUEUED_ENQUEUE = 1;
  localparam int unsigned DEQUEUED_DONE = 2;
  localparam int unsigned DEQUEUED_GRANT = 3;
  localparam int unsigned DEQUEUED_TOKEN = 4;
  localparam int unsigned DEQUEUED_WALK = 5;
  localparam int unsigned DEQUEUED_STATUS = 6;
  localparam int unsigned GRANTED_GRANT = 0;
  localparam int unsigned GRANTED_STATUS = 1;
  localparam int unsigned CREDIT_GRANT = 0;
  localparam int unsigned CREDIT_ENQUEUE = 1;
  localparam int unsigned CREDIT_DONE = 2;
  localparam int unsigned CREDIT_TOKEN = 3;
  localparam int unsigned CREDIT_STATUS = 4;
  localparam int unsigned CREDIT_WALK = 5;
  localparam int unsigned BASE_STATUS = 0;

  localparam int unsigned STATUS_FIFO_DEPTH = 8;
  localparam int unsigned STATUS_COUNT_W = $clog2(STATUS_FIFO_DEPTH + 1);
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned AGE_FIFO_DEPTH = 3;
  localparam int unsigned RESTART_COUNT_W = $clog2(NUM_VOQS + 1);

  // One echoed cell allows a service 64 bytes, the smallest packet
  localparam int unsigned ECHO_W = TOTAL_W;
  localparam int unsigned CELL_BYTES_LOG2 = 6;
  localparam int unsigned AGE_COUNT_W = $clog2(AGE_FIFO_DEPTH + 1);

  // Queue information kept from the enqueue side
  typedef struct packed {
    logic                 known;
    total_t               cells;
    logic [ADAPTER_W-1:0] adapter;
    logic [LANE_W-1:0]    lane;
  } queue_info_t;

  typedef logic [ECHO_W-1:0] echo_t;

  // Queued totals and queue information share a table, since both are written by the enqueue lane
  typedef struct packed {
    total_t      queued;
    queue_info_t info;
  } enqueued_entry_t;

  // Credit table entry, with the echoed cells
  typedef struct packed {
    echo_t  echo;
    total_t credit;
  } credit_entry_t;

  // Sent table entry, with the cells of the same packets
  typedef struct packed {
    total_t cells;
    total_t bytes;
  } sent_entry_t;

  // Dequeued bytes and the bytes of every packet whose last cell has left, both written by the
  // dequeue lane
  typedef struct packed {
    total_t finished;
    total_t dequeued;
  } dequeued_entry_t;

  // Sent totals and the stamp of the last drain share a table written by the service-done lane
  typedef struct packed {
    sent_entry_t        sent;
    logic [STAMP_W-1:0] idle;
  } done_entry_t;

  // Offsets between the kept totals and the totals a flow status shows, set by a restart
  typedef struct packed {
    total_t queued;
    total_t cells;
    total_t credit;
  } base_entry_t;

  // Requests that the walker hands to the grant lane
  typedef enum logic [1:0] {
    WALK_AGE,
    WALK_RESTART
  } walk_request_e;

  typedef struct packed {
    walk_request_e        kind;
    logic [IQUEUE_W-1:0]  queue_id;
  } walk_request_t;

  // Grant totals kept from the grant side
  typedef struct packed {
    total_t bytes;
    total_t cells;
  } granted_t;

  logic                 running;
  logic [7:0]           table_init_done;

  // Enqueue lane
  logic                  enqueue_valid_s0;
  logic [IQUEUE_W-1:0]   enqueue_queue_s0;
  logic [PKT_LEN_W-1:0]  enqueue_bytes_s0;
  logic [CELL_INDEX_W:0] enqueue_cells_s0;
  logic [ADAPTER_W-1:0]  enqueue_adapter_s0;
  logic [LANE_W-1:0]     enqueue_lane_s0;
  logic                  enqueue_valid_s1;
  logic [IQUEUE_W-1:0]   enqueue_queue_s1;
  logic [PKT_LEN_W-1:0]  enqueue_bytes_s1;
  logic [CELL_INDEX_W:0] enqueue_cells_s1;
  logic [ADAPTER_W-1:0]  enqueue_adapter_s1;
  logic [LANE_W-1:0]     enqueue_lane_s1;
  logic                  enqueue_valid_s2;
  logic [IQUEUE_W-1:0]   enqueue_queue_s2;
  logic [PKT_LEN_W-1:0]  enqueue_bytes_s2;
  logic [CELL_INDEX_W:0] enqueue_cells_s2;
  logic [ADAPTER_W-1:0]  enqueue_adapter_s2;
  logic [LANE_W-1:0]     enqueue_lane_s2;
  logic                  enqueue_valid_s3;
  logic [IQUEUE_W-1:0]   enqueue_queue_s3;
  logic [PKT_LEN_W-1:0]  enqueue_bytes_s3;
  total_t                enqueue_queued_s3;
  queue_info_t           enqueue_info_s3;

  // Service-done lane
  logic                 done_valid_s0;
  logic [IQUEUE_W-1:0]  done_queue_s0;
  logic [BALANCE_W-1:0] done_bytes_s0;
  logic                 done_empty_s0;
  logic                 done_valid_s1;
  logic [IQUEUE_W-1:0]  done_queue_s1;
  logic [BALANCE_W-1:0] done_bytes_s1;
  logic                 done_empty_s1;
  logic                 done_valid_s2;
  logic [IQUEUE_W-1:0]  done_queue_s2;
  logic [BALANCE_W-1:0] done_bytes_s2;
  logic                 done_empty_s2;
  logic                 done_valid_s3;
  logic [IQUEUE_W-1:0]  done_queue_s3;
  logic                 done_charged_s3;
  logic                 done_empty_s3;
  logic [ISLOT_W:0]     done_cells_s0;
  logic [ISLOT_W:0]     done_cells_s1;
  logic [ISLOT_W:0]     done_cells_s2;
  sent_entry_t          done_sent_s3;
  total_t               done_rested_s3;
  logic [STAMP_W-1:0]   done_idle_s3;
  logic                 done_dropped;
  logic                 done_backlog;

  // Dequeue lane, one packet start or end per cycle
  logic                 dequeue_cell;
  logic                 finish_start;
  logic [IQUEUE_W-1:0]  dequeue_queue_next;
  logic                 dequeue_valid_s0;
  logic [IQUEUE_W-1:0]  dequeue_queue_s0;
  total_t               dequeue_bytes_s0;
  total_t               finish_bytes_s0;
  logic                 dequeue_valid_s1;
  logic [IQUEUE_W-1:0]  dequeue_queue_s1;
  total_t               dequeue_bytes_s1;
  total_t               finish_bytes_s1;
  logic                 dequeue_valid_s2;
  logic [IQUEUE_W-1:0]  dequeue_queue_s2;
  total_t               dequeue_bytes_s2;
  total_t               finish_bytes_s2;
  logic                 dequeue_valid_s3;
  logic [IQUEUE_W-1:0]  dequeue_queue_s3;
  total_t               dequeue_total_s3;
  total_t               finish_total_s3;

  // Grant lane
  logic                 grant_valid_s0;
  logic                 age_valid_s0;
  logic                 age_valid_s1;
  logic                 age_valid_s2;
  logic                 age_valid_s3;
  walk_request_e        age_kind_s0;
  walk_request_e        age_kind_s1;
  walk_request_e        age_kind_s2;
  walk_request_e        age_kind_s3;
  total_t               age_credit_s3;
  sent_entry_t          age_sent_s3;
  logic                 restart_apply;
  logic                 charge_valid;
  logic [IQUEUE_W-1:0]  charge_queue;
  total_t               charge_bytes;
  logic                 charge_take;
  logic                 dequeue_start;
  logic                 dequeue_charge_s0;
  logic                 dequeue_charge_s1;
  logic                 dequeue_charge_s2;
  logic                 dequeue_charge_s3;
  echo_t                age_echo_s3;
  logic                 age_allowed_s3;
  logic                 age_apply;
  logic [IQUEUE_W-1:0]  grant_queue_next;
  logic [IQUEUE_W-1:0]  grant_queue_s0;
  granted_t             grant_total_s0;
  logic                 grant_valid_s1;
  logic [IQUEUE_W-1:0]  grant_queue_s1;
  granted_t             grant_total_s1;
  logic                 grant_valid_s2;
  logic [IQUEUE_W-1:0]  grant_queue_s2;
  granted_t             grant_total_s2;
  logic                 grant_valid_s3;
  logic [IQUEUE_W-1:0]  grant_queue_s3;
  logic                 grant_stale_s3;
  logic                 grant_clamped_s3;
  granted_t             grant_granted_s3;
  total_t               grant_credit_s3;
  echo_t                grant_echo_s3;
  credit_entry_t        grant_before_s3;

  // Table ports, where some readers use only one of the two stages
  /* verilator lint_off UNUSEDSIGNAL */
  logic [5:0][IQUEUE_W-1:0] queued_read;
  enqueued_entry_t [5:0]    enqueued_s2;
  enqueued_entry_t [5:0]    enqueued_s3;
  total_t [5:0]             queued_s2;
  total_t [5:0]             queued_s3;
  queue_info_t [5:0]        info_s2;
  queue_info_t [5:0]        info_s3;
  logic [0:0][IQUEUE_W-1:0] base_read;
  base_entry_t [0:0]        base_s2;
  base_entry_t [0:0]        base_s3;
  logic [5:0][IQUEUE_W-1:0] sent_read;
  done_entry_t [5:0]        done_entry_s2;
  done_entry_t [5:0]        done_entry_s3;
  sent_entry_t [5:0]        sent_s2;
  sent_entry_t [5:0]        sent_s3;
  logic [5:0][STAMP_W-1:0]  idle_s2;
  logic [5:0][STAMP_W-1:0]  idle_s3;
  logic [6:0][IQUEUE_W-1:0] dequeued_read;
  dequeued_entry_t [6:0]    dequeued_entry_s2;
  dequeued_entry_t [6:0]    dequeued_entry_s3;
  total_t [6:0]             dequeued_s2;
  total_t [6:0]             dequeued_s3;
  total_t [6:0]             finished_s2;
  logic [1:0][IQUEUE_W-1:0] granted_read;
  granted_t [1:0]           granted_s2;
  granted_t [1:0]           granted_s3;
  logic [5:0][IQUEUE_W-1:0] credit_read;
  credit_entry_t [5:0]      credit_s2;
  credit_entry_t [5:0]      credit_s3;
  logic [0:0][IQUEUE_W-1:0] report_read;
  total_t [0:0]             report_s2;
  total_t [0:0]             report_s3;
  logic [0:0][IQUEUE_W-1:0] stamp_read;
  logic [0:0][STAMP_W-1:0]  stamp_s2;
  logic [0:0][STAMP_W-1:0]  stamp_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decisions
  logic [NUM_IQUEUES-1:0] token_held;
  logic                   enqueue_held;
  logic                   grant_held;
  logic                   walk_held;
  logic [NUM_IQUEUES-1:0] token_issued;
  logic                   enqueue_push;
  logic                   enqueue_status;
  logic                   done_push;
  logic                   done_direct;
  logic                   done_status;
  logic                   grant_push;
  logic                   grant_status;
  logic                   walk_status;
  logic                   walk_age;
  logic                   age_pending;
  walk_request_t          age_request;
  walk_request_t          walk_request;
  logic                   walk_push;
  logic                   age_take;
  logic                   age_backed_up;
  logic [AGE_COUNT_W-1:0] age_count;

  // Refresh walker
  logic [STAMP_W-1:0]     now;
  logic                   walk_valid_s0;
  logic [IQUEUE_W-1:0]    walk_queue_next;
  logic [IQUEUE_W-1:0]    walk_queue_s0;
  logic                   walk_valid_s1;
  logic [IQUEUE_W-1:0]    walk_queue_s1;
  logic                   walk_valid_s2;
  logic [IQUEUE_W-1:0]    walk_queue_s2;
  logic                   walk_valid_s3;
  logic [IQUEUE_W-1:0]    walk_queue_s3;
  logic                   walk_restarting_s1;
  logic                   walk_restarting_s2;
  logic                   walk_restarting_s3;

  // Peer restart
  logic                       restart_active;
  logic                       restart_swept;
  logic                       restart_wait;
  logic [ADAPTER_W-1:0]       restart_adapter;
  logic [RESTART_COUNT_W-1:0] restart_visits;
  logic                       restart_done;

  // Token issue
  logic                 token_pick_valid;
  logic [IQUEUE_W-1:0]  token_pick_queue;
  logic                 token_valid_i1;
  logic                 token_valid_i2;
  logic                 token_valid_i3;
  logic [IQUEUE_W-1:0]  token_queue_i1;
  logic [IQUEUE_W-1:0]  token_queue_i2;
  logic [IQUEUE_W-1:0]  token_queue_i3;
  total_t               token_balance_i3;
  logic                 token_flushed_i3;
  logic                 token_return_i3;
  logic                 token_out_valid;
  logic [IQUEUE_W-1:0]  token_out_queue;
  logic [BALANCE_W-1:0] token_out_budget;

  // Status issue
  logic                      status_pick_valid;
  logic [IQUEUE_W-1:0]       status_pick_queue;
  logic                      status_enable;
  logic                      status_valid_i1;
  logic                      status_valid_i2;
  logic                      status_valid_i3;
  logic                      status_send_i3;
  logic [IQUEUE_W-1:0]       status_queue_i1;
  logic [IQUEUE_W-1:0]       status_queue_i2;
  logic [IQUEUE_W-1:0]       status_queue_i3;
  peer_message_t             status_message_i3;
  logic [STATUS_COUNT_W-1:0] status_count;
  logic                      status_fifo_ready;
  logic                      report_write;
  logic [IQUEUE_W-1:0]       report_queue;
  total_t                    report_queued;

  assign running = cfg.run && (table_init_done == '1);

  // Positive balance, as a signed difference of totals
  function automatic logic positive(total_t value);
    positive = (value != '0) && !value[TOTAL_W-1];
  endfunction

  // An echo is the queued cells of some flow status, so it ends on a packet boundary, and an echo
  // ahead of the cells already started covers the whole head packet.
  function automatic logic echo_ahead(echo_t echo, echo_t started);
    echo_t difference;
    difference = echo - started;
    echo_ahead = (difference != '0) && !difference[ECHO_W-1];
  endfunction

  // Cap a positive balance at 64 bytes per echoed cell not yet started. Every packet has at least 64
  // bytes per cell, so a service that starts packets while its budget is positive stays in the echo.
  // The balance, the cap and their comparison are three sums side by side rather than a compare
  // behind a subtraction, which would not fit the cycle.
  function automatic logic [BALANCE_W-1:0] echo_budget(total_t credit, total_t charged, echo_t echo, echo_t started);
    logic [BALANCE_W-1:0] balance;
    logic [BALANCE_W-1:0] cap;
    total_t               beyond;
    balance = BALANCE_W'(credit - charged);
    cap     = BALANCE_W'((echo - started) << CELL_BYTES_LOG2);
    beyond  = credit - charged - (echo << CELL_BYTES_LOG2) + (started << CELL_BYTES_LOG2);
    echo_budget = beyond[TOTAL_W-1] ? balance : cap;
  endfunction

  function automatic logic unicast(logic [IQUEUE_W-1:0] queue);
    unicast = !queue[IQUEUE_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  // Hold grant messages back while two aging requests wait
  assign grant_in.ready = running && !age_backed_up;

  assign dequeue_start = cells.valid && cells.ready && cells.info.first && unicast(cells.info.queue_id);
  assign finish_start  = cells.valid && cells.ready && cells.info.last && unicast(cells.info.queue_id);
  assign dequeue_cell  = dequeue_start || finish_start;

  // Queues that the lanes read in the next cycle
  assign dequeue_queue_next = dequeue_cell ? cells.info.queue_id : charge_queue;
  assign grant_queue_next   = age_take ? age_request.queue_id
                                       : voq_index(grant_in.message.message.port, grant_in.message.message.tclass);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueue_valid_s0 <= 1'b0;
      done_valid_s0    <= 1'b0;
      dequeue_valid_s0 <= 1'b0;
      dequeue_charge_s0 <= 1'b0;
      grant_valid_s0   <= 1'b0;
      age_valid_s0     <= 1'b0;
    end else begin
      enqueue_valid_s0 <= running && enqueue.valid;
      done_valid_s0    <= running && service_done.valid;
      dequeue_valid_s0 <= running && (dequeue_cell || charge_take);
      dequeue_charge_s0 <= running && !dequeue_cell && charge_take;
      grant_valid_s0   <= grant_in.valid && grant_in.ready
                          && (grant_in.message.message.msg_type == MSG_GRANT);
      age_valid_s0     <= age_take;
    end
  end

  always_ff @(posedge clk) begin
    enqueue_queue_s0   <= enqueue.queue_id;
    enqueue_bytes_s0   <= enqueue.bytes;
    enqueue_cells_s0   <= enqueue.cells;
    enqueue_adapter_s0 <= enqueue.dst_adapter;
    enqueue_lane_s0    <= enqueue.dst_lane;
    done_queue_s0      <= service_done.queue_id;
    done_bytes_s0      <= service_done.bytes;
    done_empty_s0      <= service_done.empty;
    done_cells_s0      <= service_done.cells;
    dequeue_queue_s0   <= dequeue_queue_next;
    dequeue_bytes_s0   <= dequeue_start ? total_t'(cells.info.packet_bytes) : dequeue_cell ? '0 : charge_bytes;
    finish_bytes_s0    <= finish_start ? total_t'(cells.info.packet_bytes) : dequeue_cell ? '0 : charge_bytes;
    grant_queue_s0     <= grant_queue_next;
    grant_total_s0     <= '{bytes: grant_in.message.message.total0, cells: grant_in.message.message.total1};
  end

  // ---------------------------------------------------------------------------
  // Lane pipelines: read at s0, operands at s2, write and decide at s3
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueue_valid_s1 <= 1'b0;
      enqueue_valid_s2 <= 1'b0;
      enqueue_valid_s3 <= 1'b0;
      done_valid_s1    <= 1'b0;
      done_valid_s2    <= 1'b0;
      done_valid_s3    <= 1'b0;
      grant_valid_s1   <= 1'b0;
      grant_valid_s2   <= 1'b0;
      grant_valid_s3   <= 1'b0;
      dequeue_valid_s1 <= 1'b0;
      dequeue_charge_s1 <= 1'b0;
      dequeue_charge_s2 <= 1'b0;
      dequeue_charge_s3 <= 1'b0;
      dequeue_valid_s2 <= 1'b0;
      dequeue_valid_s3 <= 1'b0;
      age_valid_s1     <= 1'b0;
      age_valid_s2     <= 1'b0;
      age_valid_s3     <= 1'b0;
    end else begin
      enqueue_valid_s1 <= enqueue_valid_s0;
      enqueue_valid_s2 <= enqueue_valid_s1;
      enqueue_valid_s3 <= enqueue_valid_s2;
      done_valid_s1    <= done_valid_s0;
      done_valid_s2    <= done_valid_s1;
      done_valid_s3    <= done_valid_s2;
      grant_valid_s1   <= grant_valid_s0;
      grant_valid_s2   <= grant_valid_s1;
      grant_valid_s3   <= grant_valid_s2;
      dequeue_valid_s1 <= dequeue_valid_s0;
      dequeue_charge_s1 <= dequeue_charge_s0;
      dequeue_charge_s2 <= dequeue_charge_s1;
      dequeue_charge_s3 <= dequeue_charge_s2;
      dequeue_valid_s2 <= dequeue_valid_s1;
      dequeue_valid_s3 <= dequeue_valid_s2;
      age_valid_s1     <= age_valid_s0;
      age_valid_s2     <= age_valid_s1;
      age_valid_s3     <= age_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    age_kind_s0 <= age_request.kind;
    age_kind_s1 <= age_kind_s0;
    age_kind_s2 <= age_kind_s1;
    age_kind_s3 <= age_kind_s2;
  end

  always_ff @(posedge clk) begin
    enqueue_bytes_s1   <= enqueue_bytes_s0;
    enqueue_cells_s1   <= enqueue_cells_s0;
    enqueue_adapter_s1 <= enqueue_adapter_s0;
    enqueue_lane_s1    <= enqueue_lane_s0;
    enqueue_bytes_s2   <= enqueue_bytes_s1;
    enqueue_cells_s2   <= enqueue_cells_s1;
    enqueue_adapter_s2 <= enqueue_adapter_s1;
    enqueue_lane_s2    <= enqueue_lane_s1;
    done_bytes_s1      <= done_bytes_s0;
    done_bytes_s2      <= done_bytes_s1;
    done_empty_s1      <= done_empty_s0;
    done_empty_s2      <= done_empty_s1;
    done_cells_s1      <= done_cells_s0;
    done_cells_s2      <= done_cells_s1;
    grant_total_s1     <= grant_total_s0;
    grant_total_s2     <= grant_total_s1;
    dequeue_bytes_s1   <= dequeue_bytes_s0;
    dequeue_bytes_s2   <= dequeue_bytes_s1;
    finish_bytes_s1    <= finish_bytes_s0;
    finish_bytes_s2    <= finish_bytes_s1;
  end

  // Queue numbers follow the table pipelines
  always_ff @(posedge clk) begin
    enqueue_queue_s1 <= enqueue_queue_s0;
    enqueue_queue_s2 <= enqueue_queue_s1;
    enqueue_queue_s3 <= enqueue_queue_s2;
    done_queue_s1    <= done_queue_s0;
    done_queue_s2    <= done_queue_s1;
    done_queue_s3    <= done_queue_s2;
    grant_queue_s1   <= grant_queue_s0;
    grant_queue_s2   <= grant_queue_s1;
    grant_queue_s3   <= grant_queue_s2;
    dequeue_queue_s1 <= dequeue_queue_s0;
    dequeue_queue_s2 <= dequeue_queue_s1;
    dequeue_queue_s3 <= dequeue_queue_s2;
  end

  // Add the packet to the queued totals
  always_ff @(posedge clk) begin
    enqueue_bytes_s3  <= enqueue_bytes_s2;
    enqueue_queued_s3 <= queued_s2[QUEUED_ENQUEUE] + total_t'(enqueue_bytes_s2);
    enqueue_info_s3   <= '{
        known: 1'b1,
        cells: info_s2[INFO_ENQUEUE].cells + total_t'(enqueue_cells_s2),
        adapter: enqueue_adapter_s2,
        lane: enqueue_lane_s2
    };
  end

  // Charge the service to the sent total
  always_ff @(posedge clk) begin
    done_charged_s3 <= (done_bytes_s2 != '0);
    done_rested_s3  <= sent_s2[SENT_DONE].bytes + total_t'(done_bytes_s2);
    done_empty_s3   <= done_empty_s2;
    done_idle_s3    <= idle_s2[SENT_DONE];
    done_sent_s3    <= '{
        cells: sent_s2[SENT_DONE].cells + total_t'(done_cells_s2),
        bytes: sent_s2[SENT_DONE].bytes + total_t'(done_bytes_s2)
    };
  end

  // Charge a packet start to the dequeued total and a packet end to the finished total. A flush
  // charge goes to both, because a dropped packet counts as sent.
  always_ff @(posedge clk) begin
    dequeue_total_s3 <= dequeued_s2[DEQUEUED_DEQUEUE] + dequeue_bytes_s2;
    finish_total_s3  <= finished_s2[DEQUEUED_DEQUEUE] + finish_bytes_s2;
  end

  // Aging leaves a zero balance. Every condition is judged at s2 on the state that s3 starts from,
  // so aging comes first among the events of its cycle and the credit write enable at s3 is a flop.
  always_ff @(posedge clk) begin
    age_credit_s3   <= dequeued_s2[DEQUEUED_GRANT];
    age_echo_s3     <= credit_s2[CREDIT_GRANT].echo;
    age_allowed_s3  <= (cfg.vca_aging_time != '0)
                       && ((now + 1'b1 - idle_s2[IDLE_GRANT]) >= cfg.vca_aging_time)
                       && held_after(grant_queue_s2)
                       && (queued_s2[QUEUED_GRANT] == sent_s2[SENT_GRANT].bytes)
                       && positive(credit_s2[CREDIT_GRANT].credit - dequeued_s2[DEQUEUED_GRANT]);
    age_sent_s3     <= sent_s2[SENT_GRANT];
  end


  // Take grant totals that are ahead, then clamp the balance at the limit. A packet start on the same
  // queue in this cycle is charged first, so the clamp sees the balance after every event of the
  // cycle whatever their order. Each sum below is written whole so that it maps to one carry-save
  // tree and one adder.
  logic   grant_bytes_ahead;
  logic   grant_cells_ahead;
  total_t grant_step;
  total_t grant_start_bytes;
  total_t grant_credit_raw;
  total_t grant_credit_clamped;
  total_t grant_excess;
  logic   grant_over_limit;

  assign grant_start_bytes = (dequeue_valid_s2 && dequeue_queue_s2 == grant_queue_s2) ? dequeue_bytes_s2
                                                                                       : '0;
  assign grant_step = grant_total_s2.bytes - granted_s2[GRANTED_GRANT].bytes;
  assign grant_bytes_ahead = positive(grant_step);
  assign grant_cells_ahead = total_ahead(grant_total_s2.cells, granted_s2[GRANTED_GRANT].cells);
  assign grant_credit_raw = credit_s2[CREDIT_GRANT].credit + grant_total_s2.bytes - granted_s2[GRANTED_GRANT].bytes;
  assign grant_excess = credit_s2[CREDIT_GRANT].credit + grant_total_s2.bytes - granted_s2[GRANTED_GRANT].bytes
                        - dequeued_s2[DEQUEUED_GRANT] - grant_start_bytes - total_t'(cfg.vca_balance_limit);
  assign grant_over_limit = grant_bytes_ahead && positive(grant_excess);
  assign grant_credit_clamped = dequeued_s2[DEQUEUED_GRANT] + grant_start_bytes + total_t'(cfg.vca_balance_limit);

  always_ff @(posedge clk) begin
    grant_stale_s3   <= !grant_bytes_ahead && !grant_cells_ahead;
    grant_clamped_s3 <= grant_over_limit;
    grant_granted_s3 <= '{
        bytes: grant_bytes_ahead ? grant_total_s2.bytes : granted_s2[GRANTED_GRANT].bytes,
        cells: grant_cells_ahead ? grant_total_s2.cells : granted_s2[GRANTED_GRANT].cells
    };
    grant_before_s3  <= credit_s2[CREDIT_GRANT];
    grant_echo_s3    <= grant_cells_ahead
                        ? credit_s2[CREDIT_GRANT].echo
                          + grant_total_s2.cells - granted_s2[GRANTED_GRANT].cells
                        : credit_s2[CREDIT_GRANT].echo;
    if (grant_over_limit) grant_credit_s3 <= grant_credit_clamped;
    else if (grant_bytes_ahead) grant_credit_s3 <= grant_credit_raw;
    else grant_credit_s3 <= credit_s2[CREDIT_GRANT].credit;
  end

  // ---------------------------------------------------------------------------
  // Refresh walker, one unicast queue per cycle
  // ---------------------------------------------------------------------------

  // Count cycles for the status stamps
  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // Step through the unicast queues. The table copies register the next queue themselves.
  always_comb begin
    if (!rst_n) walk_queue_next = '0;
    else if (!walk_valid_s0) walk_queue_next = walk_queue_s0;
    else if (walk_queue_s0 == IQUEUE_W'(NUM_VOQS - 1)) walk_queue_next = '0;
    else walk_queue_next = walk_queue_s0 + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) walk_valid_s0 <= 1'b0;
    else walk_valid_s0 <= running;
  end

  always_ff @(posedge clk) walk_queue_s0 <= walk_queue_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_s1 <= 1'b0;
      walk_valid_s2 <= 1'b0;
      walk_valid_s3 <= 1'b0;
      walk_queue_s1 <= '0;
      walk_queue_s2 <= '0;
      walk_queue_s3 <= '0;
      walk_restarting_s1 <= 1'b0;
      walk_restarting_s2 <= 1'b0;
      walk_restarting_s3 <= 1'b0;
    end else begin
      walk_valid_s1 <= walk_valid_s0;
      walk_valid_s2 <= walk_valid_s1;
      walk_valid_s3 <= walk_valid_s2;
      walk_restarting_s1 <= walk_valid_s0 && restart_active && !restart_swept;
      walk_restarting_s2 <= walk_restarting_s1;
      walk_restarting_s3 <= walk_restarting_s2;
      walk_queue_s1 <= walk_queue_s0;
      walk_queue_s2 <= walk_queue_s1;
      walk_queue_s3 <= walk_queue_s2;
    end
  end

  // A restart shows the peer the packets still queued as if just appended: the flow-status totals
  // start from the sent totals of this moment, the granted totals and the echo start again, and the
  // balance is cleared. A service in flight keeps its budget, so the balance can end below minus
  // one maximum packet by what that service still starts.
  credit_entry_t credit_write_data;
  base_entry_t   base_write_data;

  always_comb begin
    if (restart_apply) begin
      credit_write_data = '{echo: age_sent_s3.cells, credit: age_credit_s3};
    end else if (age_valid_s3) begin
      credit_write_data = '{echo: age_echo_s3, credit: age_credit_s3};
    end else begin
      credit_write_data = '{echo: grant_echo_s3, credit: grant_credit_s3};
    end
  end

  assign base_write_data = '{queued: age_sent_s3.bytes, cells: age_sent_s3.cells, credit: age_credit_s3};

  // Restart every queue toward a peer in one sweep of the walker, starting from the queue it visits
  // next, then wait until the last request has left the grant lane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_active  <= 1'b0;
      restart_swept   <= 1'b0;
      restart_wait    <= 1'b0;
      restart_adapter <= '0;
      restart_visits  <= '0;
      restart_done    <= 1'b0;
    end else begin
      restart_done <= 1'b0;
      if (!restart_active) begin
        if (!peer_reset.request) restart_wait <= 1'b0;
        if (running && peer_reset.request && !restart_wait && !restart_done) begin
          restart_active  <= 1'b1;
          restart_swept   <= 1'b0;
          restart_adapter <= peer_reset.adapter;
          restart_visits  <= '0;
        end
      end else if (!restart_swept) begin
        if (walk_valid_s0) restart_visits <= restart_visits + 1'b1;
        if (walk_valid_s0 && (restart_visits == RESTART_COUNT_W'(NUM_VOQS - 1))) restart_swept <= 1'b1;
      end else if (!walk_restarting_s1 && !walk_restarting_s2 && !walk_restarting_s3 && !age_pending
                   && !age_valid_s0 && !age_valid_s1 && !age_valid_s2 && !age_valid_s3) begin
        restart_active <= 1'b0;
        restart_wait   <= 1'b1;
        restart_done   <= 1'b1;
      end
    end
  end

  assign peer_reset.done = restart_done;

  // ---------------------------------------------------------------------------
  // Tables split by writer
  // ---------------------------------------------------------------------------

  // Each copy registers the queue of the next cycle, so the lanes read at s0 as before
  assign queued_read[QUEUED_ENQUEUE] = enqueue.queue_id;
  assign queued_read[QUEUED_DONE]    = service_done.queue_id;
  assign queued_read[QUEUED_GRANT]   = grant_queue_next;
  assign queued_read[QUEUED_STATUS]  = status_pick_queue;
  assign queued_read[QUEUED_WALK]    = walk_queue_next;
  assign queued_read[QUEUED_TOKEN]   = token_pick_queue;
  assign base_read[BASE_STATUS]      = status_pick_queue;
  assign sent_read[SENT_DONE]        = service_done.queue_id;
  assign sent_read[SENT_GRANT]       = grant_queue_next;
  assign sent_read[SENT_STATUS]      = status_pick_queue;
  assign sent_read[SENT_WALK]        = walk_queue_next;
  assign sent_read[SENT_ENQUEUE]     = enqueue.queue_id;
  assign sent_read[SENT_TOKEN]       = token_pick_queue;
  assign dequeued_read[DEQUEUED_WALK]    = walk_queue_next;
  assign dequeued_read[DEQUEUED_DEQUEUE] = dequeue_queue_next;
  assign dequeued_read[DEQUEUED_ENQUEUE] = enqueue.queue_id;
  assign dequeued_read[DEQUEUED_DONE]    = service_done.queue_id;
  assign dequeued_read[DEQUEUED_GRANT]   = grant_queue_next;
  assign dequeued_read[DEQUEUED_TOKEN]   = token_pick_queue;
  assign dequeued_read[DEQUEUED_STATUS]  = status_pick_queue;
  assign granted_read[GRANTED_GRANT] = grant_queue_next;
  assign granted_read[GRANTED_STATUS] = status_pick_queue;
  assign credit_read[CREDIT_GRANT]   = grant_queue_next;
  assign credit_read[CREDIT_ENQUEUE] = enqueue.queue_id;
  assign credit_read[CREDIT_DONE]    = service_done.queue_id;
  assign credit_read[CREDIT_TOKEN]   = token_pick_queue;
  assign credit_read[CREDIT_STATUS]  = status_pick_queue;
  assign credit_read[CREDIT_WALK]    = walk_queue_next;
  assign report_read[0]              = enqueue.queue_id;
  assign stamp_read[0]               = walk_queue_next;

  enqueued_entry_t enqueue_write_data;
  done_entry_t     done_write_data;
  dequeued_entry_t dequeue_write_data;

  assign enqueue_write_data = '{queued: enqueue_queued_s3, info: enqueue_info_s3};
  assign done_write_data    = '{sent: done_sent_s3, idle: done_backlog ? done_idle_s3 : now};
  assign dequeue_write_data = '{finished: finish_total_s3, dequeued: dequeue_total_s3};

  bvx_vca_table #(
    .WIDTH($bits(enqueued_entry_t)),
    .READERS(6)
  ) u_enqueued (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(table_init_done[0]),
    .write(enqueue_valid_s3),
    .write_queue(enqueue_queue_s3),
    .write_data(enqueue_write_data),
    .read_queue_next(queued_read),
    .value_s2(enqueued_s2),
    .value_s3(enqueued_s3)
  );

  for (genvar reader = 0; reader < 6; reader++) begin : g_enqueued
    assign queued_s2[reader] = enqueued_s2[reader].queued;
    assign queued_s3[reader] = enqueued_s3[reader].queued;
    assign info_s2[reader]   = enqueued_s2[reader].info;
    assign info_s3[reader]   = enqueued_s3[reader].info;
  end

  // A drain writes the cycle stamp, any other service keeps the stamp of the last drain
  bvx_vca_table #(
    .WIDTH($bits(done_entry_t)),
    .READERS(6)
  ) u_sent (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(table_init_done[1]),
    .write(done_valid_s3),
    .write_queue(done_queue_s3),
    .write_data(done_write_data),
    .read_queue_next(sent_read),
    .value_s2(done_entry_s2),
    .value_s3(done_entry_s3)
  );

  for (genvar reader = 0; reader < 6; reader++) begin : g_sent
    assign sent_s2[reader] = done_entry_s2[reader].sent;
    assign sent_s3[reader] = done_entry_s3[reader].sent;
    assign idle_s2[reader] = done_entry_s2[reader].idle;
    assign idle_s3[reader] = done_entry_s3[reader].idle;
  end

  bvx_vca_table #(
    .WIDTH($bits(dequeued_entry_t)),
    .READERS(7)
  ) u_dequeued (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(table_init_done[2]),
    .write(dequeue_valid_s3),
    .write_queue(dequeue_queue_s3),
    .write_data(dequeue_write_data),
    .read_queue_next(dequeued_read),
    .value_s2(dequeued_entry_s2),
    .value_s3(dequeued_entry_s3)
  );

  for (genvar reader = 0; reader < 7; reader++) begin : g_dequeued
    assign dequeued_s2[reader] = dequeued_entry_s2[reader].dequeued;
    assign dequeued_s3[reader] = dequeued_entry_s3[reader].dequeued;
    assign finished_s2[reader] = dequeued_entry_s2[reader].finished;
  end

  bvx_vca_table #(
    .WIDTH($bits(granted_t)),
    .READERS(2)
  ) u_granted (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(table_init_done[3]),
    .write((grant_valid_s3 && !grant_stale_s3) || restart_apply),
    .write_queue(grant_queue_s3),
    .write_data(restart_apply ? '0 : grant_granted_s3),
    .read_queue_next(granted_read),
    .value_s2(granted_s2),
    .value_s3(granted_s3)
  );

  bvx_vca_table #(
    .WIDTH($bits(credit_entry_t)),
    .READERS(6)
  ) u_credit (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(table_init_done[4]),
    .write((grant_valid_s3 && !grant_stale_s3) || age_apply || restart_apply),
    .write_queue(grant_queue_s3),
    .write_data(credit_write_data),
    .read_queue_next(credit_read),
    .value_s2(credit_s2),
    .value_s3(credit_s3)
  );

  // Offsets for flow status, written by the grant lane on a restart
  bvx_vca_table #(
    .WIDTH($bits(base_entry_t)),
    .READERS(1)
  ) u_base (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(table_init_done[5]),
    .write(restart_apply),
    .write_queue(grant_queue_s3),
    .write_data(base_write_data),
    .read_queue_next(base_read),
    .value_s2(base_s2),
    .value_s3(base_s3)
  );

  bvx_vca_table #(
    .WIDTH(TOTAL_W),
    .READERS(1)
  ) u_report (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(table_init_done[6]),
    .write(report_write),
    .write_queue(report_queue),
    .write_data(report_queued),
    .read_queue_next(report_read),
    .value_s2(report_s2),
    .value_s3(report_s3)
  );

  bvx_vca_table #(
    .WIDTH(STAMP_W),
    .READERS(1)
  ) u_stamp (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(table_init_done[7]),
    .write(report_write),
    .write_queue(report_queue),
    .write_data(now),
    .read_queue_next(stamp_read),
    .value_s2(stamp_s2),
    .value_s3(stamp_s3)
  );

  // ---------------------------------------------------------------------------
  // Decisions on tokens and flow status
  // ---------------------------------------------------------------------------

  // Balance and need as seen after every write of this cycle
  total_t enqueue_balance;
  total_t done_balance;
  total_t grant_balance;
  total_t enqueue_queued_before;
  logic   enqueue_needy;
  logic   enqueue_needy_before;
  logic   enqueue_step_reached;
  logic   grant_backlog;
  logic   grant_same_queue;
  logic   walk_needy;
  logic   walk_due;
  logic   walk_idle;
  logic   enqueue_covered;
  logic   done_covered;
  logic   grant_covered;
  total_t walk_balance;
  logic   walk_backlog;
  logic   walk_waiting;
  total_t walk_unsent;
  logic   walk_restart;
  logic   walk_dropped;
  logic   walk_token;
  logic   walk_covered;
  logic   enqueue_settled;
  logic   done_echo_wait;
  logic   grant_settled;

  assign enqueue_balance       = credit_s3[CREDIT_ENQUEUE].credit - dequeued_s3[DEQUEUED_ENQUEUE];
  assign enqueue_queued_before = queued_s3[QUEUED_ENQUEUE] - total_t'(enqueue_bytes_s3);
  assign enqueue_needy         = total_ahead(queued_s3[QUEUED_ENQUEUE], credit_s3[CREDIT_ENQUEUE].credit);
  assign enqueue_needy_before  = total_ahead(enqueue_queued_before, credit_s3[CREDIT_ENQUEUE].credit);
  assign enqueue_step_reached  = (queued_s3[QUEUED_ENQUEUE] - report_s3[0]) >= total_t'(cfg.vca_status_step);
  assign enqueue_covered       = echo_ahead(credit_s3[CREDIT_ENQUEUE].echo, sent_s3[SENT_ENQUEUE].cells);

  assign done_balance = credit_s3[CREDIT_DONE].credit - dequeued_s3[DEQUEUED_DONE];
  assign done_backlog = (queued_s3[QUEUED_DONE] != sent_s3[SENT_DONE].bytes);
  // A service that dropped packets for the flush reports bytes that no packet start charged
  assign done_dropped = (done_rested_s3 != dequeued_s3[DEQUEUED_DONE]);

  // A queue whose dropped packets are not yet charged waits for the charge before its next service
  assign enqueue_settled = (sent_s3[SENT_ENQUEUE].bytes == dequeued_s3[DEQUEUED_ENQUEUE]);
  assign grant_settled   = (sent_s3[SENT_GRANT].bytes == dequeued_s3[DEQUEUED_GRANT]);
  assign done_covered = echo_ahead(credit_s3[CREDIT_DONE].echo, done_sent_s3.cells);
  assign done_echo_wait = done_valid_s3 && unicast(done_queue_s3) && done_backlog && positive(done_balance)
                          && !done_covered && !done_dropped;

  assign grant_balance = credit_s3[CREDIT_GRANT].credit - dequeued_s3[DEQUEUED_GRANT];
  assign grant_backlog = (queued_s3[QUEUED_GRANT] != sent_s3[SENT_GRANT].bytes);
  assign grant_covered = echo_ahead(credit_s3[CREDIT_GRANT].echo, sent_s3[SENT_GRANT].cells);

  // Refresh a queue that is needy or waits for an echo when its last flow status is at least the
  // refresh time old. Stamps wrap at 16 bits, so a refresh time within one sweep of 65,536 cycles
  // can miss visits.
  assign walk_needy   = total_ahead(queued_s3[QUEUED_WALK], credit_s3[CREDIT_WALK].credit);
  assign walk_balance = credit_s3[CREDIT_WALK].credit - dequeued_s3[DEQUEUED_WALK];
  assign walk_backlog = (queued_s3[QUEUED_WALK] != sent_s3[SENT_WALK].bytes);
  assign walk_unsent  = sent_s3[SENT_WALK].bytes - dequeued_s3[DEQUEUED_WALK];
  assign walk_covered = echo_ahead(credit_s3[CREDIT_WALK].echo, sent_s3[SENT_WALK].cells);
  assign walk_waiting = walk_held && walk_backlog && positive(walk_balance) && !walk_covered;
  assign walk_due   = (now - stamp_s3[0]) >= cfg.vca_refresh_time;

  // Age a balance left on a drained queue that has held the token for the aging time. The grant lane
  // checks every condition again before it writes, because a packet may have arrived since the visit.
  // The walker judges the drain stamp at s2 and so misses a drain in its s3 cycle, which the grant
  // lane then sees.
  always_ff @(posedge clk) begin
    walk_idle <= (cfg.vca_aging_time != '0) && ((now + 1'b1 - idle_s2[IDLE_WALK]) >= cfg.vca_aging_time);
  end

  // Let the grant lane alone release a token when both lanes see it held in one cycle
  assign grant_same_queue = grant_push && (grant_queue_s3 == enqueue_queue_s3);

  always_comb begin
    age_apply     = age_valid_s3 && (age_kind_s3 == WALK_AGE) && age_allowed_s3;
    restart_apply = age_valid_s3 && (age_kind_s3 == WALK_RESTART);

    enqueue_push   = enqueue_valid_s3 && enqueue_held && !grant_same_queue
                     && (!unicast(enqueue_queue_s3)
                         || (positive(enqueue_balance) && enqueue_covered && enqueue_settled));
    enqueue_status = enqueue_valid_s3 && unicast(enqueue_queue_s3)
                     && ((enqueue_needy && !enqueue_needy_before)
                         || (enqueue_needy && enqueue_step_reached)
                         || positive(enqueue_balance));

    done_push   = done_valid_s3 && done_backlog
                  && (!unicast(done_queue_s3) || (positive(done_balance) && done_covered && !done_dropped));
    done_status = done_valid_s3 && unicast(done_queue_s3)
                  && ((done_charged_s3 && !positive(done_balance))
                      || (done_backlog && positive(done_balance) && !done_covered));

    grant_push   = grant_valid_s3 && !grant_stale_s3 && grant_held && grant_backlog
                   && positive(grant_balance) && grant_covered && grant_settled;
    grant_status = (grant_valid_s3 && (grant_clamped_s3 || (grant_stale_s3 && !positive(grant_balance))))
                   || (grant_valid_s3 && !grant_stale_s3 && grant_held && grant_backlog
                       && positive(grant_balance) && !grant_covered)
                   || age_apply || restart_apply;

    walk_status = walk_valid_s3 && info_s3[INFO_WALK].known && (walk_needy || walk_waiting) && walk_due;

    walk_age  = walk_valid_s3 && walk_idle && walk_held && !walk_backlog
                && positive(walk_balance);

    walk_restart = walk_valid_s3 && walk_restarting_s3 && info_s3[INFO_WALK].known
                   && (info_s3[INFO_WALK].adapter == restart_adapter);
    walk_dropped = walk_valid_s3 && walk_held && (walk_unsent != '0);
    walk_token = walk_valid_s3 && walk_held && walk_backlog && !walk_dropped
                 && ((info_s3[INFO_WALK].known && flush.flush[info_s3[INFO_WALK].adapter])
                     || (positive(walk_balance) && walk_covered));

    walk_push          = walk_restart || (walk_age && !walk_dropped);
    walk_request.queue_id = walk_queue_s3;
    walk_request.kind  = walk_restart ? WALK_RESTART : WALK_AGE;
  end

  // Charge the packets that the flush dropped to the dequeued total in a cycle without a packet
  // start. They never reached the dispatcher, so no dequeue event counted them.
  assign charge_take = charge_valid && !dequeue_cell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_valid <= 1'b0;
      charge_queue <= '0;
      charge_bytes <= '0;
    end else if (charge_take) begin
      charge_valid <= 1'b0;
    end else if (walk_dropped && !charge_valid) begin
      charge_valid <= 1'b1;
      charge_queue <= walk_queue_s3;
      charge_bytes <= walk_unsent;
    end
  end

  // Queue aging requests for free cycles of the grant lane. The walker may find one due in every
  // cycle, so two waiting requests take the lane from grant messages rather than lose a visit.
  assign age_backed_up = (age_count >= AGE_COUNT_W'(2));
  assign age_take = running && age_pending
                    && (age_backed_up || !(grant_in.valid && (grant_in.message.message.msg_type == MSG_GRANT)));

  // The count alone keeps the queue from filling
  /* verilator lint_off PINCONNECTEMPTY */
  bvx_fifo #(
    .DEPTH(AGE_FIFO_DEPTH),
    .WIDTH($bits(walk_request_t))
  ) u_age_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(walk_push),
    .in_ready(),
    .in_data(walk_request),
    .out_valid(age_pending),
    .out_ready(age_take),
    .out_data(age_request),
    .count(age_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Token location per queue, set while credit accounting holds it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_held <= '1;
    end else begin
      if (enqueue_push) token_held[enqueue_queue_s3] <= 1'b0;
      if (grant_push) token_held[grant_queue_s3] <= 1'b0;
      if (walk_token) token_held[walk_queue_s3] <= 1'b0;
      if (token_return_i3) token_held[token_queue_i3] <= 1'b1;
      if (done_valid_s3) token_held[done_queue_s3] <= !done_push;
    end
  end

  // Read the token bit of each s3 queue at s2 and apply the token writes of that cycle, in the
  // order of the update above, to keep the read of the whole vector out of the s3 decisions
  function automatic logic held_after(logic [IQUEUE_W-1:0] queue);
    held_after = token_held[queue];
    if (enqueue_push && (enqueue_queue_s3 == queue)) held_after = 1'b0;
    if (grant_push && (grant_queue_s3 == queue)) held_after = 1'b0;
    if (walk_token && (walk_queue_s3 == queue)) held_after = 1'b0;
    if (token_return_i3 && (token_queue_i3 == queue)) held_after = 1'b1;
    if (done_valid_s3 && (done_queue_s3 == queue)) held_after = !done_push;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueue_held <= 1'b1;
      grant_held   <= 1'b1;
      walk_held    <= 1'b1;
    end else begin
      enqueue_held <= held_after(enqueue_queue_s2);
      grant_held   <= held_after(grant_queue_s2);
      walk_held    <= held_after(walk_queue_s2);
    end
  end

  // Unicast tokens whose budget has been read, until their service is done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_issued <= '0;
    end else begin
      if (done_valid_s3) token_issued[done_queue_s3] <= 1'b0;
      if (token_valid_i3 && unicast(token_queue_i3) && !token_return_i3) token_issued[token_queue_i3] <= 1'b1;
      if (done_direct && unicast(done_queue_s3)) token_issued[done_queue_s3] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Token issue
  // ---------------------------------------------------------------------------

  bvx_vca_pending #(
    .SETTERS(4)
  ) u_token_pending (
    .clk(clk),
    .rst_n(rst_n),
    .set({walk_token, grant_push, done_push && !done_direct, enqueue_push}),
    .set_queue({walk_queue_s3, grant_queue_s3, done_queue_s3, enqueue_queue_s3}),
    .enable(running),
    .pick_valid(token_pick_valid),
    .pick_queue(token_pick_queue)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid_i1  <= 1'b0;
      token_valid_i2  <= 1'b0;
      token_valid_i3  <= 1'b0;
      token_out_valid <= 1'b0;
    end else begin
      token_valid_i1  <= token_pick_valid;
      token_valid_i2  <= token_valid_i1;
      token_valid_i3  <= token_valid_i2;
      token_out_valid <= (token_valid_i3 && !token_return_i3) || done_direct;
    end
  end

  assign token_balance_i3 = credit_s2[CREDIT_TOKEN].credit - dequeued_s2[DEQUEUED_TOKEN];
  assign token_flushed_i3 = info_s2[INFO_TOKEN].known && flush.flush[info_s2[INFO_TOKEN].adapter];

  // Take back a unicast token that a restart left without credit or echo while it waited in the
  // pending set
  assign token_return_i3 = token_valid_i3 && unicast(token_queue_i3) && !token_flushed_i3
                           && !(positive(token_balance_i3)
                                && echo_ahead(credit_s2[CREDIT_TOKEN].echo, sent_s2[SENT_TOKEN].cells));

  // Hand a returning token straight back out when the issue stage is free. The done lane already
  // holds the exact balance, and skipping the pending set takes five cycles off the service loop.
  assign done_direct = done_push && !token_valid_i3;

  // Give the balance within the echo as budget, and an unlimited one to multicast queues. A unicast
  // queue toward a flushed adapter also gets an unlimited budget, because the buffer manager drops
  // its packets instead of sending them. If the flush ends while such a token is out, its service
  // sends what it starts without credit.
  always_ff @(posedge clk) begin
    token_queue_i1 <= token_pick_queue;
    token_queue_i2 <= token_queue_i1;
    token_queue_i3 <= token_queue_i2;
    if (done_direct) begin
      token_out_queue <= done_queue_s3;
      if (!unicast(done_queue_s3)) token_out_budget <= '1;
      else token_out_budget <= echo_budget(credit_s3[CREDIT_DONE].credit, dequeued_s3[DEQUEUED_DONE],
                                           credit_s3[CREDIT_DONE].echo, done_sent_s3.cells);
    end else begin
      token_out_queue <= token_queue_i3;
      if (!unicast(token_queue_i3)) token_out_budget <= '1;
      else if (token_flushed_i3) token_out_budget <= '1;
      else token_out_budget <= echo_budget(credit_s2[CREDIT_TOKEN].credit, dequeued_s2[DEQUEUED_TOKEN],
                                           credit_s2[CREDIT_TOKEN].echo, sent_s2[SENT_TOKEN].cells);
    end
  end

  // ---------------------------------------------------------------------------
  // Credit top-up of a service in progress
  // ---------------------------------------------------------------------------

  // A service may spend the credit and echo that its queue holds beyond the packets sent before it
  // started, and the sent totals stand still while it runs. A grant that raises that allowance after
  // the budget was read sends the increase to the service engine, which drops it if the service has
  // ended.
  total_t               topup_rested_s3;
  logic                 topup_valid_s4;
  logic [IQUEUE_W-1:0]  topup_queue_s4;
  logic [BALANCE_W-1:0] topup_after_s4;
  logic [BALANCE_W-1:0] topup_before_s4;
  logic                 topup_out_valid;
  logic [IQUEUE_W-1:0]  topup_out_queue;
  logic [BALANCE_W-1:0] topup_out_bytes;

  // Send nothing for a service whose done report is already in the done lane, because the token may
  // leave again before the top-up and would then count it twice
  logic topup_done_near;

  assign topup_done_near = (done_valid_s1 && (done_queue_s1 == grant_queue_s3))
                           || (done_valid_s2 && (done_queue_s2 == grant_queue_s3))
                           || (done_valid_s3 && (done_queue_s3 == grant_queue_s3));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      topup_valid_s4  <= 1'b0;
      topup_out_valid <= 1'b0;
    end else begin
      topup_valid_s4  <= grant_valid_s3 && !grant_stale_s3 && token_issued[grant_queue_s3] && !topup_done_near;
      topup_out_valid <= topup_valid_s4 && (topup_after_s4 != topup_before_s4);
    end
  end

  // Bytes charged to the queue when its service started
  always_ff @(posedge clk) topup_rested_s3 <= sent_s2[SENT_GRANT].bytes;

  always_ff @(posedge clk) begin
    topup_queue_s4  <= grant_queue_s3;
    topup_after_s4  <= echo_budget(grant_credit_s3, topup_rested_s3, grant_echo_s3, sent_s3[SENT_GRANT].cells);
    topup_before_s4 <= echo_budget(grant_before_s3.credit, topup_rested_s3, grant_before_s3.echo,
                                   sent_s3[SENT_GRANT].cells);
    topup_out_queue <= topup_queue_s4;
    topup_out_bytes <= topup_after_s4 - topup_before_s4;
  end

  assign topup.valid    = topup_out_valid;
  assign topup.queue_id = topup_out_queue;
  assign topup.bytes    = topup_out_bytes;
  assign topup.cells    = '0;

  assign token.valid    = token_out_valid;
  assign token.queue_id = token_out_queue;
  assign token.budget   = token_out_budget;

  // ---------------------------------------------------------------------------
  // Flow-status issue
  // ---------------------------------------------------------------------------

  // Start a pick only while the message buffer has room for every pick in flight
  assign status_enable = running
      && (32'(status_count) + 32'(status_pick_valid) + 32'(status_valid_i1) + 32'(status_valid_i2)
          + 32'(status_valid_i3)
          <= STATUS_FIFO_DEPTH - 2);

  bvx_vca_pending #(
    .SETTERS(4)
  ) u_status_pending (
    .clk(clk),
    .rst_n(rst_n),
    .set({walk_status, grant_status, done_status, enqueue_status}),
    .set_queue({walk_queue_s3, grant_queue_s3, done_queue_s3, enqueue_queue_s3}),
    .enable(status_enable),
    .pick_valid(status_pick_valid),
    .pick_queue(status_pick_queue)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_valid_i1 <= 1'b0;
      status_valid_i2 <= 1'b0;
      status_valid_i3 <= 1'b0;
      report_write    <= 1'b0;
    end else begin
      status_valid_i1 <= status_pick_valid;
      status_valid_i2 <= status_valid_i1;
      status_valid_i3 <= status_valid_i2;
      report_write    <= status_send_i3;
    end
  end

  always_ff @(posedge clk) begin
    status_queue_i1 <= status_pick_queue;
    status_queue_i2 <= status_queue_i1;
    status_queue_i3 <= status_queue_i2;
    report_queue    <= status_queue_i3;
    report_queued   <= queued_s2[QUEUED_STATUS];
  end

  // Send nothing for a queue that never held a packet, since its destination adapter is not known
  assign status_send_i3 = status_valid_i3 && info_s2[INFO_STATUS].known;

  // Report as sent every packet whose last cell has left, or the served total where that is ahead
  // because a service dropped packets that the walker has not yet charged. Both differences are
  // formed beside the comparison, and equal totals give either, so the choice takes only the sign.
  total_t status_finished;
  total_t status_served;
  total_t status_lead;

  assign status_finished = finished_s2[DEQUEUED_STATUS] - base_s2[BASE_STATUS].queued;
  assign status_served   = sent_s2[SENT_STATUS].bytes - base_s2[BASE_STATUS].queued;
  assign status_lead     = finished_s2[DEQUEUED_STATUS] - sent_s2[SENT_STATUS].bytes;

  // Snapshot every total of the queue in one cycle
  always_comb begin
    status_message_i3                          = '0;
    status_message_i3.peer                     = info_s2[INFO_STATUS].adapter;
    status_message_i3.message.msg_type         = MSG_FLOW_STATUS;
    status_message_i3.message.port             = status_queue_i3[CLASS_W+:FPORT_W];
    status_message_i3.message.tclass           = status_queue_i3[CLASS_W-1:0];
    status_message_i3.message.total0           = queued_s2[QUEUED_STATUS] - base_s2[BASE_STATUS].queued;
    status_message_i3.message.total1           = info_s2[INFO_STATUS].cells - base_s2[BASE_STATUS].cells;
    status_message_i3.message.total2           = !status_lead[TOTAL_W-1] ? status_finished : status_served;
    status_message_i3.message.total3           = granted_s2[GRANTED_STATUS].bytes - credit_s2[CREDIT_STATUS].credit
                                                 + base_s2[BASE_STATUS].credit;
    status_message_i3.message.reserved[LANE_W-1:0] = info_s2[INFO_STATUS].lane;
  end

  bvx_fifo #(
    .DEPTH(STATUS_FIFO_DEPTH),
    .WIDTH($bits(peer_message_t))
  ) u_status_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(status_send_i3),
    .in_ready(status_fifo_ready),
    .in_data(status_message_i3),
    .out_valid(status_out.valid),
    .out_ready(status_out.ready),
    .out_data(status_out.message),
    .count(status_count)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.grant_in       <= grant_valid_s3;
      events.grant_stale    <= grant_valid_s3 && grant_stale_s3;
      events.credit_clamped <= grant_valid_s3 && grant_clamped_s3;
      events.status_out     <= status_out.valid && status_out.ready;
      events.credit_aged    <= age_apply;
      events.status_refresh <= walk_status;
      events.topup          <= topup_out_valid;
      events.echo_wait      <= done_echo_wait;
      events.flush_charged  <= dequeue_valid_s3 && dequeue_charge_s3;
      events.queue_restarted <= restart_apply;
    end
  end

endmodule

// Egress port scheduler and host transmit

module bvx_eps
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  config_t                                       cfg,
         bvx_eq_read_if.port_scheduler                  queues,
  output logic                                          tvalid,
  input  logic                                          tready,
  output logic                         [    HOST_W-1:0] tdata,
  output logic                         [HOST_BYTES-1:0] tkeep,
  output logic                                          tlast,
  output logic                         [    LANE_W-1:0] tdest,
  output logic                         [HTX_USER_W-1:0] tuser,
  input  logic                         [   PAUSE_W-1:0] pause_in,
  output eps_events_t                                   events,
  output logic                         [ NUM_LANES-1:0] lanes_busy
);

  localparam int unsigned OUTPUT_DEPTH = BANK_READ_LATENCY + 2;
  localparam int unsigned OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int unsigned FREE_DEPTH = 4;

  typedef struct packed {
    logic [BANK_ID_W-1:0]  first_bank;
    logic                  second_valid;
    logic [BANK_ID_W-1:0]  second_bank;
    logic [HOST_BYTES-1:0] keep;
    logic                  last;
    logic [LANE_W-1:0]     dest;
    htx_user_t             user;
  } beat_info_t;

  typedef struct packed {
    logic [HOST_W-1:0]     data;
    logic [HOST_BYTES-1:0] keep;
    logic                  last;
    logic [LANE_W-1:0]     dest;
    htx_user_t             user;
  } beat_t;

  typedef struct packed {
    logic [EQUEUE_W-1:0]   queue_id;
    logic [REFCOUNT_W-1:0] fanout;
    logic [ESLOT_W-1:0]    slot;
  } free_t;

  logic       [        BANK_ID_W-1:0]                last_bank;
  logic       [        NUM_LANES-1:0][   LANE_W-1:0] lane_port;
  logic       [        NUM_LANES-1:0]                is_port;
  logic       [        NUM_LANES-1:0]                serving;
  logic       [        NUM_LANES-1:0][   LANE_W-1:0] lane_owner;
  logic       [        NUM_LANES-1:0][NUM_LANES-1:0] owner_mask;

  // Per-port signals
  logic       [        NUM_LANES-1:0]                select_valid;
  logic       [        NUM_LANES-1:0][  CLASS_W-1:0] select_class;
  logic       [        NUM_LANES-1:0]                prefetch_ready;
  logic       [          PAUSE_W-1:0]                pause;
  logic       [          PAUSE_W-1:0]                pause_live;
  logic       [        NUM_LANES-1:0]                giveback_request;
  logic       [        NUM_LANES-1:0]                giveback_grant;
  logic       [        NUM_LANES-1:0][ EQUEUE_W-1:0] giveback_queue;
  logic       [        NUM_LANES-1:0][  ESLOT_W-1:0] giveback_slot;
  logic       [           LANE_W-1:0]                giveback_port;
  logic                                              giveback_any;
  logic       [        NUM_LANES-1:0]                pop_request;
  logic       [        NUM_LANES-1:0]                pop_grant;
  logic       [           LANE_W-1:0]                pop_port;
  logic                                              pop_any;
  logic       [           LANE_W-1:0]                pop_ports         [POP_LATENCY];
  logic       [           LANE_W-1:0]                response_port;
  logic       [        NUM_LANES-1:0]                skip_request;
  logic       [        NUM_LANES-1:0][  ESLOT_W-1:0] skip_address;
  logic       [        NUM_LANES-1:0]                skip_grant;
  logic                                              skip_any;
  logic       [        NUM_LANES-1:0]                third_request;
  logic       [        NUM_LANES-1:0][  ESLOT_W-1:0] third_address;
  logic       [        NUM_LANES-1:0]                third_grant;
  logic                                              third_any;
  logic       [        NUM_LANES-1:0]                beat_ready;
  logic       [        NUM_LANES-1:0]                beat_allowed;
  logic       [        NUM_LANES-1:0]                issue;
  logic       [        NUM_LANES-1:0][  ESLOT_W-1:0] first_slot;
  logic       [        NUM_LANES-1:0][BANK_ID_W-1:0] first_bank;
  logic       [        NUM_LANES-1:0]                second_valid;
  logic       [        NUM_LANES-1:0][  ESLOT_W-1:0] second_slot;
  logic       [        NUM_LANES-1:0][BANK_ID_W-1:0] second_bank;
  logic       [        NUM_LANES-1:0][          7:0] keep_bytes;
  logic       [        NUM_LANES-1:0]                last;
  htx_user_t  [        NUM_LANES-1:0]                user;
  logic       [        NUM_LANES-1:0]                drop;
  logic       [        NUM_LANES-1:0]                holding;
  logic       [        NUM_LANES-1:0]                free_first;
  logic       [        NUM_LANES-1:0][  ESLOT_W-1:0] free_first_slot;
  logic       [        NUM_LANES-1:0]                free_second;
  logic       [        NUM_LANES-1:0][  ESLOT_W-1:0] free_second_slot;
  logic       [        NUM_LANES-1:0][ EQUEUE_W-1:0] queue_id;
  logic       [        NUM_LANES-1:0][REFCOUNT_W-1:0] fanout;

  // Beat selection
  logic                                              beat_any;
  logic       [           LANE_W-1:0]                beat_port;
  logic                                              beat_drop;
  logic                                              output_room;
  logic                                              free_room;
  logic       [   OUTPUT_COUNT_W-1:0]                output_count;
  logic                                              output_push;
  beat_t                                             output_beat;
  beat_t                                             head_beat;
  beat_info_t                                        issue_info;
  beat_info_t                                        pipe_info         [BANK_READ_LATENCY];
  logic       [BANK_READ_LATENCY-1:0]                pipe_valid;
  logic       [   OUTPUT_COUNT_W-1:0]                in_flight;
  logic       [       HOST_BYTES-1:0]                issue_keep;

  // FIFO levels that the credits already cover
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                              output_accept;
  logic       [                  2:0]                first_free_count;
  logic       [                  2:0]                second_free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Free FIFOs
  logic                                              first_free_ready;
  logic                                              second_free_ready;
  logic                                              first_free_valid;
  logic                                              second_free_valid;
  free_t                                             first_free_head;
  free_t                                             second_free_head;

  // Register pause, so that selection and start see the same value
  always_ff @(posedge clk) begin
    if (!rst_n) pause <= '0;
    else pause <= pause_in;
  end

  // Cell grid and breakout
  always_comb begin
    case (cfg.cell_size)
      CELL_SIZE_192: last_bank = BANK_ID_W'(2);
      CELL_SIZE_256: last_bank = BANK_ID_W'(3);
      default:       last_bank = BANK_ID_W'(1);
    endcase
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_port[lane] = port_of_lane(cfg.breakout, LANE_W'(lane));
    assign is_port[lane]   = (lane_port[lane] == LANE_W'(lane)) && cfg.lane_enable[lane];
    assign pause_live[lane*NUM_CLASSES+:NUM_CLASSES] = pause[lane*NUM_CLASSES+:NUM_CLASSES] &
        {NUM_CLASSES{serving[lane]}};
  end

  // Register the ports in service, so that they act with the same delay as pause
  always_ff @(posedge clk) begin
    if (!rst_n) serving <= '0;
    else serving <= is_port;
  end

  // A context that is not a first lane owns its own lane while it drains the queues of a former port
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_owner[lane] = ((lane_port[lane] != LANE_W'(lane)) &&
          (holding[lane] || (queues.nonempty[lane*NUM_CLASSES+:NUM_CLASSES] != '0))) ? LANE_W'(lane) :
          lane_port[lane];
    end
  end

  // Register the owner of every lane as a one-hot mask for the lane arbiters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) owner_mask[lane] <= NUM_LANES'(1);
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) owner_mask[lane] <= NUM_LANES'(1) << lane_owner[lane];
    end
  end

  // Report the lanes that still hold packets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lanes_busy <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lanes_busy[lane] <= holding[lane] || (queues.nonempty[lane*NUM_CLASSES+:NUM_CLASSES] != '0);
      end
    end
  end

  // Index of a one-hot grant
  function automatic logic [LANE_W-1:0] grant_port(logic [NUM_LANES-1:0] grant);
    grant_port = '0;
    for (int port = 0; port < NUM_LANES; port++) grant_port = grant_port | (LANE_W'(port) & {LANE_W{grant[port]}});
  endfunction

  // Port contexts, one per possible first lane
  for (genvar port = 0; port < NUM_LANES; port++) begin : g_port
    bvx_eps_class_select u_class_select (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(queues.nonempty[port*NUM_CLASSES+:NUM_CLASSES] & ~pause_live[port*NUM_CLASSES+:NUM_CLASSES]),
      .strict(cfg.eps_class_strict),
      .weight(cfg.eps_class_weight),
      .take(pop_grant[port]),
      .select_valid(select_valid[port]),
      .select_class(select_class[port])
    );

    assign pop_request[port] = cfg.run && select_valid[port] && prefetch_ready[port];

    bvx_eps_port u_port (
      .clk(clk),
      .rst_n(rst_n),
      .last_bank(last_bank),
      .pause(pause_live[port*NUM_CLASSES+:NUM_CLASSES]),
      .discard(!serving[port]),
      .pop_issued(pop_grant[port]),
      .packet_valid(queues.packet_valid && (response_port == LANE_W'(port))),
      .packet(queues.packet),
      .packet_fanout(queues.packet_fanout),
      .packet_second(queues.packet_second),
      .prefetch_ready(prefetch_ready[port]),
      .giveback_request(giveback_request[port]),
      .giveback_queue(giveback_queue[port]),
      .giveback_slot(giveback_slot[port]),
      .giveback_grant(giveback_grant[port]),
      .skip_data(queues.skip_data),
      .skip_request(skip_request[port]),
      .skip_address(skip_address[port]),
      .skip_grant(skip_grant[port]),
      .third_data(queues.third_data),
      .third_request(third_request[port]),
      .third_address(third_address[port]),
      .third_grant(third_grant[port]),
      .beat_ready(beat_ready[port]),
      .issue(issue[port]),
      .first_slot(first_slot[port]),
      .first_bank(first_bank[port]),
      .second_valid(second_valid[port]),
      .second_slot(second_slot[port]),
      .second_bank(second_bank[port]),
      .keep_bytes(keep_bytes[port]),
      .last(last[port]),
      .user(user[port]),
      .drop(drop[port]),
      .holding(holding[port]),
      .free_first(free_first[port]),
      .free_first_slot(free_first_slot[port]),
      .free_second(free_second[port]),
      .free_second_slot(free_second_slot[port]),
      .queue_id(queue_id[port]),
      .fanout(fanout[port])
    );

    assign beat_allowed[port] = beat_ready[port] && (output_room || drop[port]) && free_room;
  end

  // Pop one head packet per cycle, shared by lane like the beats, because one-beat packets need a pop
  // for every beat
  bvx_eps_lane_arbiter #(
    .N(NUM_LANES)
  ) u_pop_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .owner_mask(owner_mask),
    .request(pop_request),
    .grant(pop_grant),
    .grant_valid(pop_any)
  );

  assign pop_port = grant_port(pop_grant);

  assign queues.pop_valid = pop_any;
  assign queues.pop_queue = {pop_port, select_class[pop_port]};

  // Track the port of each pop until its packet comes back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < POP_LATENCY; stage++) pop_ports[stage] <= '0;
    end else begin
      pop_ports[0] <= pop_port;
      for (int stage = 1; stage < POP_LATENCY; stage++) pop_ports[stage] <= pop_ports[stage-1];
    end
  end

  assign response_port = pop_ports[POP_LATENCY-1];

  // Share beats by lane so that each port gets its lane count
  bvx_eps_lane_arbiter #(
    .N(NUM_LANES)
  ) u_lane_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .owner_mask(owner_mask),
    .request(beat_allowed),
    .grant(issue),
    .grant_valid(beat_any)
  );

  assign beat_port = grant_port(issue);
  assign beat_drop = drop[beat_port];

  // Hand back one paused packet per cycle
  bvx_rr_arbiter #(
    .N(NUM_LANES)
  ) u_giveback_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(giveback_request),
    .advance(giveback_any),
    .grant(giveback_grant),
    .grant_index(giveback_port),
    .grant_valid(giveback_any)
  );

  assign queues.return_valid = giveback_any;
  assign queues.return_queue = giveback_queue[giveback_port];
  assign queues.return_slot  = giveback_slot[giveback_port];

  // Share the two link read ports by lane too. A beat that finishes a slot waits for the read that
  // addresses that slot, so every context must get link reads at the rate of its beats.
  bvx_eps_lane_arbiter #(
    .N(NUM_LANES)
  ) u_skip_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .owner_mask(owner_mask),
    .request(skip_request),
    .grant(skip_grant),
    .grant_valid(skip_any)
  );

  bvx_eps_lane_arbiter #(
    .N(NUM_LANES)
  ) u_third_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .owner_mask(owner_mask),
    .request(third_request),
    .grant(third_grant),
    .grant_valid(third_any)
  );

  // Address the link tables from the one granted context
  always_comb begin
    queues.skip_slot  = '0;
    queues.third_slot = '0;
    for (int port = 0; port < NUM_LANES; port++) begin
      queues.skip_slot  = queues.skip_slot | (skip_address[port] & {ESLOT_W{skip_grant[port]}});
      queues.third_slot = queues.third_slot | (third_address[port] & {ESLOT_W{third_grant[port]}});
    end
  end

  assign queues.skip_read  = skip_any;
  assign queues.third_read = third_any;

  // Bank reads of the chosen beat
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      queues.bank_read[bank] = beat_any && !beat_drop && ((first_bank[beat_port] == BANK_ID_W'(bank)) ||
          (second_valid[beat_port] && (second_bank[beat_port] == BANK_ID_W'(bank))));
      queues.bank_slot[bank] = (second_valid[beat_port] && (second_bank[beat_port] == BANK_ID_W'(bank))) ?
          second_slot[beat_port] : first_slot[beat_port];
    end
  end

  // Byte enables of the beat
  always_comb begin
    for (int index = 0; index < HOST_BYTES; index++) begin
      issue_keep[index] = (8'(index) < keep_bytes[beat_port]);
    end
  end

  assign issue_info = '{
          first_bank: first_bank[beat_port],
          second_valid: second_valid[beat_port],
          second_bank: second_bank[beat_port],
          keep: issue_keep,
          last: last[beat_port],
          dest: beat_port,
          user: user[beat_port]
      };

  // Carry beat info alongside the bank reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[BANK_READ_LATENCY-2:0], beat_any && !beat_drop};
    end
  end

  always_ff @(posedge clk) begin
    pipe_info[0] <= issue_info;
    for (int stage = 1; stage < BANK_READ_LATENCY; stage++) begin
      pipe_info[stage] <= pipe_info[stage-1];
    end
  end

  // Assemble two 64-byte chunks into one beat
  assign output_push = pipe_valid[BANK_READ_LATENCY-1];
  assign output_beat = '{
          data: {
            pipe_info[BANK_READ_LATENCY-1].second_valid
            ?
            queues.bank_data[pipe_info[BANK_READ_LATENCY-1].second_bank]
            :
            {BANK_W{1'b0}},
            queues.bank_data[pipe_info[BANK_READ_LATENCY-1].first_bank]
          },
          keep: pipe_info[BANK_READ_LATENCY-1].keep,
          last: pipe_info[BANK_READ_LATENCY-1].last,
          dest: pipe_info[BANK_READ_LATENCY-1].dest,
          user: pipe_info[BANK_READ_LATENCY-1].user
      };

  // Issue only with room for every beat in flight
  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < BANK_READ_LATENCY; stage++) begin
      in_flight = in_flight + OUTPUT_COUNT_W'(pipe_valid[stage]);
    end
  end

  assign output_room = (output_count + in_flight) < OUTPUT_COUNT_W'(OUTPUT_DEPTH);

  bvx_fifo #(
    .DEPTH(OUTPUT_DEPTH),
    .WIDTH($bits(beat_t))
  ) u_output (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(output_push),
    .in_ready(output_accept),
    .in_data(output_beat),
    .out_valid(tvalid),
    .out_ready(tready),
    .out_data(head_beat),
    .count(output_count)
  );

  assign tdata = head_beat.data;
  assign tkeep = head_beat.keep;
  assign tlast = head_beat.last;
  assign tdest = head_beat.dest;
  assign tuser = head_beat.user;

  // Slot frees, at most two per beat and one per cycle toward the queues
  assign free_room = first_free_ready && second_free_ready;

  bvx_fifo #(
    .DEPTH(FREE_DEPTH),
    .WIDTH($bits(free_t))
  ) u_first_free (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(beat_any && free_first[beat_port]),
    .in_ready(first_free_ready),
    .in_data({queue_id[beat_port], fanout[beat_port], free_first_slot[beat_port]}),
    .out_valid(first_free_valid),
    .out_ready(1'b1),
    .out_data(first_free_head),
    .count(first_free_count)
  );

  bvx_fifo #(
    .DEPTH(FREE_DEPTH),
    .WIDTH($bits(free_t))
  ) u_second_free (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(beat_any && free_second[beat_port]),
    .in_ready(second_free_ready),
    .in_data({queue_id[beat_port], fanout[beat_port], free_second_slot[beat_port]}),
    .out_valid(second_free_valid),
    .out_ready(!first_free_valid),
    .out_data(second_free_head),
    .count(second_free_count)
  );

  assign queues.free_valid = first_free_valid || second_free_valid;
  assign queues.free_slot  = first_free_valid ? first_free_head.slot : second_free_head.slot;
  assign queues.free_queue = first_free_valid ? first_free_head.queue_id : second_free_head.queue_id;
  assign queues.free_fanout = first_free_valid ? first_free_head.fanout : second_free_head.fanout;

  // Count transmitted and dropped packets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.packet_out     <= tvalid && tready && tlast;
      events.packet_dropped <= beat_any && beat_drop && last[beat_port];
    end
  end

endmodule

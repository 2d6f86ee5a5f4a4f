// Egress credit scheduler

module bvx_ecs
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  config_t                                       cfg,
           bvx_msg_if.sink                                status_in,
           bvx_msg_if.source                              grant_out,
           bvx_egress_status_if.scheduler                 status,
    input  logic                          [NUM_LINKS-1:0] link_rx_busy,
           bvx_peer_reset_if.unit                         peer_reset,
    output ecs_events_t                                   events
);

  localparam int unsigned STATUS_DEPTH = 2;
  localparam int unsigned OUTPUT_DEPTH = 8;
  localparam int unsigned APPEND_DEPTH = 8;
  localparam int unsigned OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int unsigned APPEND_COUNT_W = $clog2(APPEND_DEPTH + 1);

  // Keep an output slot for every operation still in the pipeline
  localparam int unsigned FIFO_MARGIN = 5;

  // Cycles a walker visit may wait before it takes the turn of a grant or status. The sweep
  // would take every free slot at the reset refresh period, so it mostly waits for a free bank.
  localparam int unsigned WALK_PATIENCE = 255;
  localparam int unsigned WALK_WAIT_W = 8;

  // Cells of one grant at each step of bytes per cell, rounded up
  logic [3:0][DENSITY_STEPS-1:0][CHARGE_W-1:0] charge_table;

  for (genvar size = 0; size < 4; size++) begin : g_charge_size
    for (genvar step = 0; step < DENSITY_STEPS; step++) begin : g_charge_step
      assign charge_table[size][step] = CHARGE_W'(((512 << size) + DENSITY_BYTES[step] - 1)
                                                  / DENSITY_BYTES[step]);
    end
  end

  // Settings derived from the configuration
  logic [CREDIT_W-1:0] credit;
  logic [ SLOTS_W-1:0] packet_cells;
  logic [DENSITY_STEPS-1:0][CHARGE_W-1:0] step_charge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit       <= '0;
      packet_cells <= '0;
      step_charge  <= '0;
    end else begin
      credit       <= credit_bytes(cfg.credit_size);
      packet_cells <= packet_slots(cfg.max_packet, cfg.cell_size);
      step_charge  <= charge_table[cfg.credit_size];
    end
  end

  // Count slots held for multicast permits
  localparam int unsigned PERMIT_PACKETS_W = PERMIT_POOL_W + CLASS_W + 1;

  logic [           CLASS_W:0] lossless_count;
  logic [PERMIT_PACKETS_W-1:0] permit_packets;
  logic [         SLOTS_W-1:0] permit_slots;

  always_comb begin
    lossless_count = '0;
    for (int index = 0; index < NUM_CLASSES; index++) begin
      lossless_count = lossless_count + (CLASS_W + 1)'(cfg.lossless[index]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      permit_packets <= '0;
      permit_slots   <= '0;
    end else begin
      permit_packets <= cfg.mc_permit_enable
                      ? PERMIT_PACKETS_W'(cfg.mc_permit_pool) * PERMIT_PACKETS_W'(lossless_count) : '0;
      permit_slots   <= SLOTS_W'(permit_packets) * packet_cells;
    end
  end

  // Register unicast arrivals
  logic                  arrival_valid;
  logic [    FLOW_W-1:0] arrival_flow;
  logic [CELL_LEN_W-1:0] arrival_bytes;
  logic [BANK_SEL_W-1:0] arrival_bank;
  logic [FLOW_BANKS-1:0]                       arrival_waiting;
  logic [FLOW_BANKS-1:0]                       arrival_forced;
  logic [FLOW_BANKS-1:0]                       take_arrival;
  logic [FLOW_BANKS-1:0][          FLOW_W-1:0] queued_flow;
  logic [FLOW_BANKS-1:0][ARRIVAL_BYTES_W-1:0] queued_bytes;
  logic [FLOW_BANKS-1:0][ARRIVAL_CELLS_W-1:0] queued_cells;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid <= 1'b0;
    end else begin
      arrival_valid <= status.arrival_valid && !status.arrival_multicast && cfg.run;
    end
  end

  always_ff @(posedge clk) begin
    if (status.arrival_valid) begin
      arrival_flow  <= status.arrival_flow;
      arrival_bytes <= status.arrival_bytes;
    end
  end

  // Buffer incoming flow status
  logic                                       status_fifo_ready;
  logic                                       status_waiting;
  logic                                       status_pop;
  peer_message_t                              status_message;
  logic          [$clog2(STATUS_DEPTH+1)-1:0] status_count;

  bvx_fifo #(
      .DEPTH(STATUS_DEPTH),
      .WIDTH($bits(peer_message_t))
  ) u_status_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(status_in.valid && cfg.run),
      .in_ready(status_fifo_ready),
      .in_data(status_in.message),
      .out_valid(status_waiting),
      .out_ready(status_pop),
      .out_data(status_message),
      .count(status_count)
  );

  assign status_in.ready = status_fifo_ready && cfg.run;

  // Flow of a flow-status message, with the destination lane in the reserved bits
  logic              status_is_flow;
  logic [FLOW_W-1:0] status_flow;

  assign status_is_flow = status_message.message.msg_type == MSG_FLOW_STATUS;
  assign status_flow = flow_index(
      status_message.message.reserved[LANE_W-1:0],
      status_message.message.tclass,
      status_message.peer
  );

  // Start once every bank has cleared its table
  logic [FLOW_BANKS-1:0] bank_init_done;
  logic                  engine_ready;

  assign engine_ready = cfg.run && (bank_init_done == '1);

  // Count write-off time while the reorder timers run
  logic [CLOCK_W-1:0] writeoff_clock;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writeoff_clock <= '0;
    end else if (cfg.run && !status.admission_stall && (link_rx_busy == '0)) begin
      writeoff_clock <= writeoff_clock + 1'b1;
    end
  end

  // Sweep the flows for write-off and polls, at most once per refresh time
  logic                   walk_active;
  logic [     FLOW_W-1:0] walk_flow;
  logic [    CLOCK_W-1:0] sweep_timer;
  logic [WALK_WAIT_W-1:0] walk_wait;
  logic                   take_walk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_flow   <= '0;
      sweep_timer <= '0;
      walk_wait   <= '0;
    end else begin
      if (sweep_timer != '1) sweep_timer <= sweep_timer + 1'b1;
      if (!walk_active && engine_ready && (sweep_timer >= cfg.vca_refresh_time)) begin
        walk_active <= 1'b1;
        sweep_timer <= '0;
      end
      if (take_walk) begin
        walk_flow <= walk_flow + 1'b1;
        walk_wait <= '0;
        if (walk_flow == FLOW_W'(NUM_FLOWS - 1)) walk_active <= 1'b0;
      end else if (walk_active && (walk_wait != WALK_WAIT_W'(WALK_PATIENCE))) begin
        walk_wait <= walk_wait + 1'b1;
      end
    end
  end

  // Flow table banks
  logic          [FLOW_BANKS-1:0]             bank_op_valid;
  flow_op_t      [FLOW_BANKS-1:0]             bank_op;
  logic          [FLOW_BANKS-1:0]             bank_message_valid;
  peer_message_t [FLOW_BANKS-1:0]             bank_message;
  logic          [FLOW_BANKS-1:0]             bank_append_valid;
  logic          [FLOW_BANKS-1:0][FLOW_W-1:0] bank_append_flow;
  logic          [FLOW_BANKS-1:0]             bank_append_strict;
  logic          [FLOW_BANKS-1:0][SHIFT_W-1:0] bank_append_fit;
  logic          [NUM_EQUEUES-1:0][SHIFT_W-1:0] list_shift;
  logic          [FLOW_BANKS-1:0]             bank_attempt_midway;
  logic          [FLOW_BANKS-1:0][FLOW_W-1:0] bank_attempt_midway_flow;
  logic          [FLOW_BANKS-1:0]             bank_attempt_ending;
  logic          [FLOW_BANKS-1:0][FLOW_W-1:0] bank_attempt_flow;
  logic          [FLOW_BANKS-1:0]             bank_result_valid;
  list_result_t  [FLOW_BANKS-1:0]             bank_result;
  logic          [FLOW_BANKS-1:0]             bank_delta_valid;
  flow_delta_t   [FLOW_BANKS-1:0]             bank_delta;
  logic          [FLOW_BANKS-1:0]             bank_status_stale;
  logic signed   [     DELTA_W:0]             buffer_room;
  logic signed   [     DELTA_W:0]             open_room;
  logic          [   SLOTS_W-1:0]             pending;
  logic                                       flows_waiting;
  logic                                       others_waiting;
  logic          [FLOW_BANKS-1:0]             bank_charge_valid;
  logic          [FLOW_BANKS-1:0][LANE_W-1:0] bank_charge_lane;
  logic signed   [FLOW_BANKS-1:0][BYTE_CHARGE_W-1:0] bank_charge_bytes;
  logic signed   [FLOW_BANKS-1:0][CELL_CHARGE_W-1:0] bank_charge_cells;

  for (genvar bank = 0; bank < FLOW_BANKS; bank++) begin : g_bank
    bvx_ecs_flows u_flows (
        .clk(clk),
        .rst_n(rst_n),
        .credit(credit),
        .packet_cells(packet_cells),
        .step_charge(step_charge),
        .source_quantum(cfg.ecs_source_quantum),
        .source_weight(cfg.ecs_source_weight),
        .source_strict(cfg.ecs_source_strict),
        .peer_open(peer_reset.open),
        .list_shift(list_shift),
        .flow_quota(cfg.ecs_flow_quota),
        .writeoff_clock(writeoff_clock),
        .writeoff_time(cfg.ero_skew_timeout),
        .buffer_room(buffer_room),
        .open_room(open_room),
        .pending(pending),
        .flows_waiting(flows_waiting),
        .others_waiting(others_waiting),
        .init_done(bank_init_done[bank]),
        .op_valid(bank_op_valid[bank]),
        .op(bank_op[bank]),
        .message_valid(bank_message_valid[bank]),
        .message(bank_message[bank]),
        .append_valid(bank_append_valid[bank]),
        .append_flow(bank_append_flow[bank]),
        .append_strict(bank_append_strict[bank]),
        .append_fit(bank_append_fit[bank]),
        .result_valid(bank_result_valid[bank]),
        .result(bank_result[bank]),
        .attempt_midway(bank_attempt_midway[bank]),
        .attempt_midway_flow(bank_attempt_midway_flow[bank]),
        .attempt_ending(bank_attempt_ending[bank]),
        .attempt_flow(bank_attempt_flow[bank]),
        .delta_valid(bank_delta_valid[bank]),
        .delta(bank_delta[bank]),
        .status_stale(bank_status_stale[bank]),
        .charge_valid(bank_charge_valid[bank]),
        .charge_lane(bank_charge_lane[bank]),
        .charge_bytes(bank_charge_bytes[bank]),
        .charge_cells(bank_charge_cells[bank])
    );
  end

  // Grant messages out, one FIFO per bank because several banks may send in one cycle
  logic          [FLOW_BANKS-1:0]                     output_ready;
  logic          [FLOW_BANKS-1:0]                     output_valid;
  logic          [FLOW_BANKS-1:0]                     output_pop;
  peer_message_t [FLOW_BANKS-1:0]                     output_head;
  logic          [FLOW_BANKS-1:0][OUTPUT_COUNT_W-1:0] output_count;
  logic          [FLOW_BANKS-1:0]                     output_room;

  for (genvar bank = 0; bank < FLOW_BANKS; bank++) begin : g_output
    bvx_fifo #(
        .DEPTH(OUTPUT_DEPTH),
        .WIDTH($bits(peer_message_t))
    ) u_output_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(bank_message_valid[bank]),
        .in_ready(output_ready[bank]),
        .in_data(bank_message[bank]),
        .out_valid(output_valid[bank]),
        .out_ready(output_pop[bank]),
        .out_data(output_head[bank]),
        .count(output_count[bank])
    );

    assign output_room[bank] = output_count[bank] <= OUTPUT_COUNT_W'(OUTPUT_DEPTH - FIFO_MARGIN);
  end

  // Offer the heads in turn. An offered message stays offered until it is taken, so the
  // channel never withdraws valid, and a head whose peer has started a restart is dropped.
  logic                  output_offered;
  logic [BANK_SEL_W-1:0] output_last;
  logic [BANK_SEL_W-1:0] output_kept;
  logic [BANK_SEL_W-1:0] output_bank;
  logic                  output_peer_open;

  // Take the first waiting head after the last one offered
  always_comb begin
    output_bank = output_last;
    for (int step = FLOW_BANKS - 1; step >= 1; step--) begin
      if (output_valid[output_last + BANK_SEL_W'(step)]) begin
        output_bank = output_last + BANK_SEL_W'(step);
      end
    end
    if (output_offered) output_bank = output_kept;
  end

  assign output_peer_open  = peer_reset.open[output_head[output_bank].peer];
  assign grant_out.valid   = output_valid[output_bank] && (output_peer_open || output_offered);
  assign grant_out.message = output_head[output_bank];

  always_comb begin
    output_pop = '0;
    output_pop[output_bank] = grant_out.ready
                            || (output_valid[output_bank] && !output_peer_open && !output_offered);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_offered <= 1'b0;
      output_last    <= '0;
      output_kept    <= '0;
    end else begin
      output_offered <= grant_out.valid && !grant_out.ready;
      output_kept    <= output_bank;
      if (output_pop != '0) output_last <= output_bank;
    end
  end

  // Flows that became active, toward the lists
  logic                      append_push;
  logic [        FLOW_W-1:0] append_push_flow;
  logic                      append_push_strict;
  logic                      append_strict;
  logic [       SHIFT_W-1:0] append_push_fit;
  logic [       SHIFT_W-1:0] append_fit;
  logic                      append_fifo_ready;
  logic                      append_valid;
  logic                      append_ready;
  logic [        FLOW_W-1:0] append_flow;
  logic [APPEND_COUNT_W-1:0] append_count;

  always_comb begin
    append_push        = 1'b0;
    append_push_flow   = bank_append_flow[0];
    append_push_strict = bank_append_strict[0];
    append_push_fit    = bank_append_fit[0];
    for (int bank = 0; bank < FLOW_BANKS; bank++) begin
      if (bank_append_valid[bank]) begin
        append_push        = 1'b1;
        append_push_flow   = bank_append_flow[bank];
        append_push_strict = bank_append_strict[bank];
        append_push_fit    = bank_append_fit[bank];
      end
    end
  end

  bvx_fifo #(
      .DEPTH(APPEND_DEPTH),
      .WIDTH(FLOW_W + 1 + SHIFT_W)
  ) u_append_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(append_push),
      .in_ready(append_fifo_ready),
      .in_data({append_push_fit, append_push_strict, append_push_flow}),
      .out_valid(append_valid),
      .out_ready(append_ready),
      .out_data({append_fit, append_strict, append_flow}),
      .count(append_count)
  );

  // Attempt outcomes toward the lists, and the attempts that return in the next two cycles
  logic              result_valid;
  list_result_t      result;
  logic              attempt_midway;
  logic [FLOW_W-1:0] attempt_midway_flow;
  logic              attempt_ending;
  logic [FLOW_W-1:0] attempt_flow;

  always_comb begin
    attempt_midway      = 1'b0;
    attempt_midway_flow = bank_attempt_midway_flow[0];
    attempt_ending      = 1'b0;
    attempt_flow        = bank_attempt_flow[0];
    for (int bank = 0; bank < FLOW_BANKS; bank++) begin
      if (bank_attempt_midway[bank]) begin
        attempt_midway      = 1'b1;
        attempt_midway_flow = bank_attempt_midway_flow[bank];
      end
      if (bank_attempt_ending[bank]) begin
        attempt_ending = 1'b1;
        attempt_flow   = bank_attempt_flow[bank];
      end
    end
  end

  always_comb begin
    result_valid = 1'b0;
    result       = bank_result[0];
    for (int bank = 0; bank < FLOW_BANKS; bank++) begin
      if (bank_result_valid[bank]) begin
        result_valid = 1'b1;
        result       = bank_result[bank];
      end
    end
  end

  // Reservation and throttling
  logic [NUM_EQUEUES-1:0] queue_open;
  logic                   slow;
  logic                   stop;

  bvx_ecs_reserve u_reserve (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .queue_slots(status.queue_slots),
      .total_slots(status.total_slots),
      .permit_slots(permit_slots),
      .delta_valid(bank_delta_valid),
      .delta(bank_delta),
      .buffer_room(buffer_room),
      .open_room(open_room),
      .pending(pending),
      .flows_waiting(flows_waiting),
      .others_waiting(others_waiting),
      .queue_open(queue_open),
      .slow(slow),
      .stop(stop)
  );

  // Port shapers and the cell shaper, charged with what each flow is expected to bring
  logic [NUM_LANES-1:0] lane_open;
  logic                 cell_open;

  bvx_ecs_shaper u_shaper (
      .clk(clk),
      .rst_n(rst_n),
      .breakout(cfg.breakout),
      .overspeed(cfg.ecs_overspeed),
      .port_rate(cfg.ecs_port_rate),
      .credit(credit),
      .charge_valid(bank_charge_valid),
      .charge_lane(bank_charge_lane),
      .charge_bytes(bank_charge_bytes),
      .charge_cells(bank_charge_cells),
      .lane_open(lane_open),
      .cell_open(cell_open)
  );

  // Count the link receive buffers asserting xoff
  localparam int unsigned LINK_COUNT_W = $clog2(NUM_LINKS + 1);

  logic [LINK_COUNT_W-1:0] links_busy;
  logic                    links_slow;
  logic                    links_stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      links_busy <= '0;
    end else begin
      links_busy <= LINK_COUNT_W'($countones(link_rx_busy));
    end
  end

  // A level of zero turns its throttle off
  assign links_slow = (cfg.ecs_link_slow != '0)
                      && ({{($bits(cfg.ecs_link_slow) - LINK_COUNT_W){1'b0}}, links_busy} >= cfg.ecs_link_slow);
  assign links_stop = (cfg.ecs_link_stop != '0)
                      && ({{($bits(cfg.ecs_link_stop) - LINK_COUNT_W){1'b0}}, links_busy} >= cfg.ecs_link_stop);

  // Hierarchy over the active lists
  logic              request_valid;
  logic              request_ready;
  logic [FLOW_W-1:0] request_flow;

  bvx_ecs_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .port_strict(cfg.ecs_port_strict),
      .port_quantum(cfg.ecs_port_quantum),
      .class_strict(cfg.ecs_class_strict),
      .class_quantum(cfg.ecs_class_quantum),
      .credit(credit),
      .enable(engine_ready && !stop && !links_stop && cell_open),
      .slow(slow || links_slow),
      .queue_open(queue_open),
      .lane_open(lane_open),
      .request_valid(request_valid),
      .request_ready(request_ready),
      .request_flow(request_flow),
      .attempt_midway(attempt_midway),
      .attempt_midway_flow(attempt_midway_flow),
      .attempt_ending(attempt_ending),
      .attempt_flow(attempt_flow),
      .result_valid(result_valid),
      .result(result),
      .append_valid(append_valid),
      .append_ready(append_ready),
      .append_flow(append_flow),
      .append_strict(append_strict),
      .append_fit(append_fit),
      .list_shift(list_shift)
  );

  // Clear the flows of one peer on request, one entry a cycle in the peer's bank
  localparam int unsigned PEER_FLOWS = NUM_LANES * NUM_CLASSES;
  localparam int unsigned PEER_INDEX_W = $clog2(PEER_FLOWS);
  localparam int unsigned RESET_DRAIN = 5;

  typedef enum logic [1:0] {
    RESET_IDLE,
    RESET_CLEAR,
    RESET_DRAIN_WAIT
  } reset_state_e;

  reset_state_e              reset_state;
  logic [PEER_INDEX_W-1:0]   reset_index;
  logic [   ADAPTER_W-1:0]   reset_peer;
  logic [             2:0]   reset_wait;
  logic                      reset_done;
  logic                      take_reset;
  logic [BANK_SEL_W-1:0]     reset_bank;
  logic [      FLOW_W-1:0]   reset_flow;

  assign reset_bank = reset_peer[BANK_SEL_W-1:0];
  assign reset_flow = {reset_index, reset_peer};
  assign take_reset = (reset_state == RESET_CLEAR) && engine_ready && !arrival_waiting[reset_bank];
  assign peer_reset.done = reset_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_state <= RESET_IDLE;
      reset_index <= '0;
      reset_peer  <= '0;
      reset_wait  <= '0;
      reset_done  <= 1'b0;
    end else begin
      reset_done <= 1'b0;
      case (reset_state)
        RESET_IDLE: begin
          if (peer_reset.request && !reset_done) begin
            reset_state <= RESET_CLEAR;
            reset_peer  <= peer_reset.adapter;
            reset_index <= '0;
          end
        end
        RESET_CLEAR: begin
          if (take_reset) begin
            reset_index <= reset_index + 1'b1;
            if (reset_index == PEER_INDEX_W'(PEER_FLOWS - 1)) begin
              reset_state <= RESET_DRAIN_WAIT;
              reset_wait  <= '0;
            end
          end
        end
        default: begin
          reset_wait <= reset_wait + 1'b1;
          if (reset_wait == 3'(RESET_DRAIN - 1)) begin
            reset_state <= RESET_IDLE;
            reset_done  <= 1'b1;
          end
        end
      endcase
    end
  end

  // Queue arrivals per bank
  for (genvar bank = 0; bank < FLOW_BANKS; bank++) begin : g_arrivals
    bvx_ecs_arrivals u_arrivals (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(arrival_valid && (arrival_bank == BANK_SEL_W'(bank))),
        .in_flow(arrival_flow),
        .in_bytes(arrival_bytes),
        .drain(reset_state != RESET_IDLE),
        .out_valid(arrival_waiting[bank]),
        .out_forced(arrival_forced[bank]),
        .out_flow(queued_flow[bank]),
        .out_bytes(queued_bytes[bank]),
        .out_cells(queued_cells[bank]),
        .take(take_arrival[bank])
    );
  end

  // Give each bank one operation a cycle. A queued arrival that must leave takes its bank
  // first and a peer reset comes next. The grant attempt, flow status and walker visit
  // share what is left, and any other queued arrival takes a bank that none of them wants.
  logic [BANK_SEL_W-1:0] request_bank;
  logic [BANK_SEL_W-1:0] status_bank;
  logic [BANK_SEL_W-1:0] walk_bank;
  logic [FLOW_BANKS-1:0] bank_free;
  logic                  walk_possible;
  logic                  walk_first;
  logic                  append_room;
  logic                  request_possible;
  logic                  status_possible;
  logic                  status_turn;
  logic                  take_request;
  logic                  take_status;
  logic                  walk_ahead;

  assign arrival_bank = arrival_flow[BANK_SEL_W-1:0];
  assign request_bank = request_flow[BANK_SEL_W-1:0];
  assign status_bank = status_flow[BANK_SEL_W-1:0];
  assign walk_bank = walk_flow[BANK_SEL_W-1:0];
  assign append_room = append_count <= APPEND_COUNT_W'(APPEND_DEPTH - FIFO_MARGIN);

  always_comb begin
    for (int bank = 0; bank < FLOW_BANKS; bank++) begin
      bank_free[bank] = engine_ready && !arrival_forced[bank]
                      && !(take_reset && (reset_bank == BANK_SEL_W'(bank)));
    end
  end

  assign request_possible = request_valid && bank_free[request_bank] && output_room[request_bank];
  assign status_possible = status_waiting && status_is_flow && bank_free[status_bank]
                         && output_room[status_bank] && append_room;
  assign walk_possible = walk_active && bank_free[walk_bank] && output_room[walk_bank];
  assign walk_first = walk_wait == WALK_WAIT_W'(WALK_PATIENCE);
  assign walk_ahead = walk_possible && walk_first;

  assign take_status = status_possible && !(walk_ahead && (walk_bank == status_bank))
                     && (status_turn || !request_possible || (request_bank != status_bank));
  assign take_request = request_possible && !(walk_ahead && (walk_bank == request_bank))
                      && !(take_status && (status_bank == request_bank));
  assign take_walk = walk_possible && (walk_first || (!(take_status && (status_bank == walk_bank))
                                                      && !(take_request && (request_bank == walk_bank))));
  assign request_ready = take_request;

  // Fill a bank that no other operation wants with its oldest arrival
  always_comb begin
    for (int bank = 0; bank < FLOW_BANKS; bank++) begin
      take_arrival[bank] = engine_ready && arrival_waiting[bank]
                         && (arrival_forced[bank]
                             || !((request_possible && (request_bank == BANK_SEL_W'(bank)))
                                  || (status_possible && (status_bank == BANK_SEL_W'(bank)))
                                  || (walk_possible && (walk_bank == BANK_SEL_W'(bank)))));
    end
  end

  assign status_pop = take_status || (status_waiting && !status_is_flow);

  always_ff @(posedge clk) begin
    if (!rst_n) status_turn <= 1'b0;
    else if (status_possible && request_possible && (request_bank == status_bank)) status_turn <= take_request;
  end

  // Route operations to the banks
  flow_op_t [FLOW_BANKS-1:0] arrival_op;
  flow_op_t request_op;
  flow_op_t status_op;
  flow_op_t walk_op;
  flow_op_t reset_op;

  always_comb begin
    for (int bank = 0; bank < FLOW_BANKS; bank++) begin
      arrival_op[bank]       = '0;
      arrival_op[bank].kind  = OP_ARRIVAL;
      arrival_op[bank].flow  = queued_flow[bank];
      arrival_op[bank].bytes = queued_bytes[bank];
      arrival_op[bank].cells = queued_cells[bank];
    end

    request_op             = '0;
    request_op.kind        = OP_GRANT;
    request_op.flow        = request_flow;

    walk_op                = '0;
    walk_op.kind           = OP_WALK;
    walk_op.flow           = walk_flow;

    reset_op               = '0;
    reset_op.kind          = OP_WALK;
    reset_op.clear         = 1'b1;
    reset_op.flow          = reset_flow;

    status_op              = '0;
    status_op.kind         = OP_STATUS;
    status_op.flow         = status_flow;
    status_op.port         = status_message.message.port;
    status_op.queued_bytes = status_message.message.total0;
    status_op.queued_cells = status_message.message.total1;
    status_op.sent_bytes   = status_message.message.total2;
    status_op.aged_bytes   = status_message.message.total3;
  end

  always_comb begin
    for (int bank = 0; bank < FLOW_BANKS; bank++) begin
      bank_op_valid[bank] = 1'b0;
      bank_op[bank]       = request_op;
      if (take_arrival[bank]) begin
        bank_op_valid[bank] = 1'b1;
        bank_op[bank]       = arrival_op[bank];
      end else if (take_reset && (reset_bank == BANK_SEL_W'(bank))) begin
        bank_op_valid[bank] = 1'b1;
        bank_op[bank]       = reset_op;
      end else if (take_request && (request_bank == BANK_SEL_W'(bank))) begin
        bank_op_valid[bank] = 1'b1;
      end else if (take_status && (status_bank == BANK_SEL_W'(bank))) begin
        bank_op_valid[bank] = 1'b1;
        bank_op[bank]       = status_op;
      end else if (take_walk && (walk_bank == BANK_SEL_W'(bank))) begin
        bank_op_valid[bank] = 1'b1;
        bank_op[bank]       = walk_op;
      end
    end
  end

  // Count events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.grant_out    <= grant_out.valid && grant_out.ready;
      events.status_in    <= take_status;
      events.status_stale <= bank_status_stale != '0;
    end
  end

endmodule

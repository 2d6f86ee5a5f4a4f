// Credit scheduler checker

module bvx_ecs_checker
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           run,
    input logic                                           grant_valid,
    input logic                                           grant_ready,
    input peer_message_t                                  grant_message,
    input logic                                           status_ready,
    input logic          [ FLOW_BANKS-1:0]                output_ready,
    input logic                                           append_push,
    input logic                                           append_fifo_ready,
    input logic          [            1:0]                status_count,
    input logic          [ FLOW_BANKS-1:0]                bank_message_valid,
    input logic          [ FLOW_BANKS-1:0]                bank_append_valid,
    input logic          [ FLOW_BANKS-1:0]                bank_result_valid,
    input logic          [ FLOW_BANKS-1:0]                bank_op_valid,
    input logic                                           attempt_ending,
    input logic          [     FLOW_W-1:0]                attempt_flow,
    input logic                                           result_valid,
    input logic          [     FLOW_W-1:0]                result_flow,
    input logic          [NUM_EQUEUES-1:0]                busy,
    input logic          [NUM_EQUEUES-1:0][  ADAPTER_W:0] count,
    input logic          [NUM_EQUEUES-1:0][ADAPTER_W-1:0] head,
    input logic          [    SLOTS_W-1:0]                reserved_total,
    input logic          [  WAITING_W-1:0]                waiting,
    input logic                                           load,
    input logic          [   EQUEUE_W-1:0]                issue_queue,
    input logic                                           request_valid,
    input logic          [     FLOW_W-1:0]                request_flow,
    input logic          [ FLOW_BANKS-1:0]                arrival_forced,
    input logic          [ FLOW_BANKS-1:0]                take_arrival,
    input logic          [ FLOW_BANKS-1:0]                arrival_full,
    input logic          [ FLOW_BANKS-1:0]                delta_valid,
    input flow_delta_t   [ FLOW_BANKS-1:0]                delta,
    input logic          [  NUM_LANES-1:0][DEFICIT_W-1:0] port_deficit,
    input logic          [NUM_EQUEUES-1:0][DEFICIT_W-1:0] class_deficit
);

  logic [EQUEUE_W-1:0] result_queue;

  assign result_queue = flow_queue(result_flow);

  // Grant channel handshake
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_ready |=> grant_valid);

  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_ready |=> $stable(
      grant_message
  ));

  a_grant_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> grant_message.message.msg_type == MSG_GRANT);

  // Nothing taken or sent before the run
  a_quiet_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !status_ready && (bank_message_valid == '0));

  // Internal buffers never overflow
  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_message_valid & ~output_ready) == '0);

  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n) append_push |-> append_fifo_ready);

  a_status_count :
  assert property (@(posedge clk) disable iff (!rst_n) status_count <= 2'd2);

  // One grant attempt and one flow status a cycle, so one outcome of each kind
  a_one_append :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_append_valid));

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_result_valid));

  // A result returns to the busy list whose head was tried
  a_result_busy :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> busy[result_queue]);

  a_result_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> head[result_queue] == result_flow[ADAPTER_W-1:0]);

  a_busy_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> count[result_queue] != '0);

  // Lists stay within the sources
  for (genvar index = 0; index < NUM_EQUEUES; index++) begin : g_list
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count[index] <= (ADAPTER_W + 1)'(NUM_ADAPTERS));
  end

  // One attempt in flight per list
  a_pick_idle_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> !busy[issue_queue] || (result_valid && (result_queue == issue_queue))
          || (attempt_ending && (flow_queue(attempt_flow) == issue_queue)));

  // A held attempt keeps its list busy and names the head of that list, or the head that a
  // result of the list in the same cycle leaves
  logic                request_on_result;
  logic [EQUEUE_W-1:0] request_queue;
  logic                moved_request;
  logic [  FLOW_W-1:0] moved_flow;

  assign request_queue = flow_queue(request_flow);
  assign request_on_result = request_valid && result_valid && (result_queue == request_queue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moved_request <= 1'b0;
      moved_flow    <= '0;
    end else begin
      moved_request <= request_on_result;
      moved_flow    <= request_flow;
    end
  end

  a_held_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid |-> busy[request_queue]
          && (request_on_result || (head[request_queue] == request_flow[ADAPTER_W-1:0])));

  a_held_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      moved_request |-> head[flow_queue(moved_flow)] == moved_flow[ADAPTER_W-1:0]);

  // Every reservation was granted against room in the buffer
  a_reservation_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_total <= SLOTS_W'(EGR_SLOTS));

  // Totals never wrap below zero
  a_reservation_sign :
  assert property (@(posedge clk) disable iff (!rst_n) !reserved_total[SLOTS_W-1]);

  a_waiting_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= WAITING_W'(NUM_FLOWS));

  // An arrival queue that must leave takes its bank, so it never fills up
  a_forced_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) (arrival_forced & ~take_arrival) == '0);

  a_arrival_room :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_full == '0);

  // A child is picked only while its deficit is positive and each pick costs at most the
  // largest credit, so no deficit falls that far
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_FLOOR = -DEFICIT_W'(4096);

  // Refills stop at a quarter of the range. One quantum and the credit of every attempt of
  // the lane still in flight can land above that, but the deficit never wraps.
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_TOP =
      DEFICIT_W'((1 << (DEFICIT_W - 2)) + (NUM_CLASSES + 2) * 4096);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_port_deficit
    a_port_deficit_floor :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(port_deficit[lane]) > DEFICIT_FLOOR);

    a_port_deficit_top :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(port_deficit[lane]) < DEFICIT_TOP);
  end

  for (genvar index = 0; index < NUM_EQUEUES; index++) begin : g_class_deficit
    a_class_deficit_floor :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(class_deficit[index]) > DEFICIT_FLOOR);

    a_class_deficit_top :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(class_deficit[index]) < DEFICIT_TOP);
  end

  // Reservations grow by at most one grant and one other operation a cycle, which the room
  // sum ORs across the banks
  logic [FLOW_BANKS-1:0] grant_grows;
  logic [FLOW_BANKS-1:0] other_grows;

  for (genvar bank = 0; bank < FLOW_BANKS; bank++) begin : g_growth
    assign grant_grows[bank] = delta_valid[bank] && (delta[bank].grant_growth != '0);
    assign other_grows[bank] = delta_valid[bank] && (delta[bank].other_growth != '0);
  end

  a_one_grant_growth :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_grows));

  a_one_other_growth :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(other_grows));

  // Banks take work only after their table is cleared
  a_op_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_op_valid != '0) |-> run);

endmodule

bind bvx_ecs bvx_ecs_checker u_ecs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run(engine_ready),
    .grant_valid(grant_out.valid),
    .grant_ready(grant_out.ready),
    .grant_message(grant_out.message),
    .status_ready(status_in.ready),
    .output_ready(output_ready),
    .append_push(append_push),
    .append_fifo_ready(append_fifo_ready),
    .status_count(status_count),
    .bank_message_valid(bank_message_valid),
    .bank_append_valid(bank_append_valid),
    .bank_result_valid(bank_result_valid),
    .bank_op_valid(bank_op_valid),
    .attempt_ending(attempt_ending),
    .attempt_flow(attempt_flow),
    .result_valid(result_valid),
    .result_flow(result.flow),
    .busy(u_sched.busy),
    .count(u_sched.count),
    .head(u_sched.head),
    .reserved_total(u_reserve.reserved_total),
    .waiting(u_reserve.waiting),
    .load(u_sched.load),
    .issue_queue(u_sched.issue_queue),
    .request_valid(request_valid),
    .request_flow(request_flow),
    .arrival_forced(arrival_forced),
    .take_arrival(take_arrival),
    .arrival_full({
      g_arrivals[3].u_arrivals.count == 3'(ARRIVAL_DEPTH),
      g_arrivals[2].u_arrivals.count == 3'(ARRIVAL_DEPTH),
      g_arrivals[1].u_arrivals.count == 3'(ARRIVAL_DEPTH),
      g_arrivals[0].u_arrivals.count == 3'(ARRIVAL_DEPTH)
    }),
    .delta_valid(bank_delta_valid),
    .delta(bank_delta),
    .port_deficit(u_sched.port_deficit),
    .class_deficit(u_sched.class_deficit)
);

// Credit scheduler active lists and hierarchy

module bvx_ecs_sched
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [     NUM_LANES-1:0] port_strict,
    input logic [  NUM_LANES*QUANTUM_W-1:0] port_quantum,
    input logic [   NUM_CLASSES-1:0] class_strict,
    input logic [NUM_CLASSES*QUANTUM_W-1:0] class_quantum,
    input logic [      CREDIT_W-1:0] credit,

    // Throttling
    input logic                   enable,
    input logic                   slow,
    input logic [NUM_EQUEUES-1:0] queue_open,
    input logic [  NUM_LANES-1:0] lane_open,

    // Grant attempt toward the flow table
    output logic              request_valid,
    input  logic              request_ready,
    output logic [FLOW_W-1:0] request_flow,

    // Outcome of an attempt, announced two cycles and a cycle ahead
    input logic              attempt_midway,
    input logic [FLOW_W-1:0] attempt_midway_flow,
    input logic              attempt_ending,
    input logic [FLOW_W-1:0] attempt_flow,
    input logic              result_valid,
    input list_result_t result,

    // Flow that became active
    input  logic              append_valid,
    output logic              append_ready,
    input  logic [FLOW_W-1:0] append_flow,
    input  logic              append_strict,
    input  logic [SHIFT_W-1:0] append_fit,

    // Doublings of the source quanta in each list
    output logic [NUM_EQUEUES-1:0][SHIFT_W-1:0] list_shift
);

  localparam int unsigned COUNT_W = ADAPTER_W + 1;
  localparam int unsigned SLOW_GAP = 3;
  localparam int unsigned RETRY_W = 8;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  typedef struct packed {
    logic               valid;
    logic [CLASS_W-1:0] tclass;
  } class_pick_t;

  typedef struct packed {
    logic              valid;
    logic [LANE_W-1:0] lane;
  } lane_pick_t;

  // First class with a request after the last one served, cyclically
  function automatic class_pick_t class_after(logic [NUM_CLASSES-1:0] request,
                                              logic [CLASS_W-1:0] last);
    logic [2*NUM_CLASSES-1:0] doubled;
    class_after = '0;
    doubled = {request, request} >> (last + 1'b1);
    for (int index = 2 * NUM_CLASSES - 1; index >= 0; index--) begin
      if (doubled[index]) class_after = '{valid: 1'b1, tclass: CLASS_W'(index + int'(last) + 1)};
    end
  endfunction

  // Highest class with a request
  function automatic class_pick_t class_highest(logic [NUM_CLASSES-1:0] request);
    class_highest = '0;
    for (int index = 0; index < NUM_CLASSES; index++) begin
      if (request[index]) class_highest = '{valid: 1'b1, tclass: CLASS_W'(index)};
    end
  endfunction

  // First lane with a request after the last one served, cyclically
  function automatic lane_pick_t lane_after(logic [NUM_LANES-1:0] request, logic [LANE_W-1:0] last);
    logic [2*NUM_LANES-1:0] doubled;
    lane_after = '0;
    doubled = {request, request} >> (last + 1'b1);
    for (int index = 2 * NUM_LANES - 1; index >= 0; index--) begin
      if (doubled[index]) lane_after = '{valid: 1'b1, lane: LANE_W'(index + int'(last) + 1)};
    end
  endfunction

  // Highest lane with a request
  function automatic lane_pick_t lane_highest(logic [NUM_LANES-1:0] request);
    lane_highest = '0;
    for (int index = 0; index < NUM_LANES; index++) begin
      if (request[index]) lane_highest = '{valid: 1'b1, lane: LANE_W'(index)};
    end
  endfunction

  // List state per output queue
  logic [NUM_EQUEUES-1:0][ADAPTER_W-1:0] head;
  logic [NUM_EQUEUES-1:0][ADAPTER_W-1:0] tail;
  logic [NUM_EQUEUES-1:0][ADAPTER_W-1:0] head_next;
  logic [NUM_EQUEUES-1:0][  COUNT_W-1:0] count;
  logic [NUM_EQUEUES-1:0]                busy;
  logic [NUM_EQUEUES-1:0][  COUNT_W-1:0] misses;
  logic [NUM_EQUEUES-1:0]                stalled;
  logic [    RETRY_W-1:0]                retry_timer;

  // Next-pointer RAM
  logic                                  next_write;
  logic [     FLOW_W-1:0]                next_write_address;
  logic [  ADAPTER_W-1:0]                next_write_data;
  logic                                  next_read;
  logic [     FLOW_W-1:0]                next_read_address;
  logic [  ADAPTER_W-1:0]                next_read_data;

  bvx_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(ADAPTER_W),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_next (
      .clk(clk),
      .rst_n(rst_n),
      .write(next_write),
      .write_address(next_write_address),
      .write_data(next_write_data),
      .read(next_read),
      .read_address(next_read_address),
      .read_data(next_read_data)
  );

  // Decode the result and the append
  logic [ EQUEUE_W-1:0] result_queue;
  logic [ADAPTER_W-1:0] append_source;
  logic [ EQUEUE_W-1:0] append_queue;
  logic                 rotate;
  logic                 append;
  logic                 append_front;

  assign result_queue = flow_queue(result.flow);
  assign append_queue = flow_queue(append_flow);
  assign append_source = append_flow[ADAPTER_W-1:0];
  assign rotate = result_valid && (result.action == LIST_ROTATE) && (count[result_queue] > 1);
  // Put a strict source at the head of its list. It waits while an attempt is in flight,
  // because the outcome of an attempt is applied to the head.
  assign append_front = append_strict && (count[append_queue] != '0);
  assign append_ready = !rotate && !(result_valid && (result_queue == append_queue))
                      && !(append_front && busy[append_queue]);
  assign append = append_valid && append_ready;

  // Write a next pointer for a rotation or an append
  always_comb begin
    next_write         = 1'b0;
    next_write_address = '0;
    next_write_data    = '0;
    if (rotate) begin
      next_write         = 1'b1;
      next_write_address = {result_queue, tail[result_queue]};
      next_write_data    = head[result_queue];
    end else if (append && append_front) begin
      next_write         = 1'b1;
      next_write_address = {append_queue, append_source};
      next_write_data    = head[append_queue];
    end else if (append && (count[append_queue] != '0)) begin
      next_write         = 1'b1;
      next_write_address = {append_queue, tail[append_queue]};
      next_write_data    = append_source;
    end
  end

  // Hold new attempts while an append has waited, so that rotations cannot keep the
  // next-pointer write port for good
  localparam int unsigned APPEND_PATIENCE = 3;

  logic [1:0] append_wait;
  logic       append_starved;

  assign append_starved = append_wait == 2'(APPEND_PATIENCE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_wait <= '0;
    end else if (!append_valid || append_ready) begin
      append_wait <= '0;
    end else if (!append_starved) begin
      append_wait <= append_wait + 1'b1;
    end
  end

  // Readiness of each list. A list whose result returns in the next cycle counts as ready, and
  // its pick is held until the result has left the head that the attempt takes. The
  // registered class stage counts the lists whose result returns a cycle later.
  logic                   held_valid;
  logic [ EQUEUE_W-1:0]   held_queue;
  logic [NUM_EQUEUES-1:0] has_flows;
  logic [NUM_EQUEUES-1:0] has_work;
  logic [NUM_EQUEUES-1:0] ready;
  logic [NUM_EQUEUES-1:0] ready_early;
  logic [NUM_EQUEUES-1:0] ready_now;
  logic [NUM_EQUEUES-1:0] ready_soon;

  always_comb begin
    for (int index = 0; index < NUM_EQUEUES; index++) begin
      has_flows[index] = (count[index] != '0) && queue_open[index];
      has_work[index] = has_flows[index] && !stalled[index];
      ready[index] = has_work[index] && !busy[index];
      ready_early[index] = ready[index] || (has_work[index] && result_valid
                         && (result_queue == EQUEUE_W'(index))
                         && !((result.action == LIST_REMOVE) && (count[index] == COUNT_W'(1)))
                         && !(held_valid && (held_queue == EQUEUE_W'(index))));
      ready_now[index] = ready_early[index] || (has_work[index] && attempt_ending
                       && (flow_queue(attempt_flow) == EQUEUE_W'(index)));
      ready_soon[index] = ready_now[index] || (has_work[index] && attempt_midway
                        && (flow_queue(attempt_midway_flow) == EQUEUE_W'(index)));
    end
  end

  // Class level: strict first, then deficit round robin
  deficit_t [NUM_EQUEUES-1:0]              class_deficit;
  deficit_t [  NUM_LANES-1:0]              port_deficit;
  logic     [  NUM_LANES-1:0][CLASS_W-1:0] class_last;
  logic     [     LANE_W-1:0]              port_last;
  logic     [  NUM_LANES-1:0]              lane_pick_valid;
  logic     [  NUM_LANES-1:0][CLASS_W-1:0] lane_pick;
  logic     [  NUM_LANES-1:0]              lane_pick_strict;
  logic     [  NUM_LANES-1:0]              class_refill;
  logic     [NUM_EQUEUES-1:0]              class_funded;
  logic     [  NUM_LANES-1:0]              port_funded;
  logic     [  NUM_LANES-1:0]              port_refill_funds;
  logic                                    port_refill;
  logic     [  NUM_LANES-1:0]              lane_work;
  logic     [  NUM_LANES-1:0]              lane_flows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_pick_valid  <= '0;
      lane_pick        <= '0;
      lane_pick_strict <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [NUM_CLASSES-1:0] strict_work;
        logic [NUM_CLASSES-1:0] weighted_ready;
        class_pick_t            strict_pick;
        class_pick_t            weighted_pick;
        for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
          strict_work[tclass] = has_work[lane*NUM_CLASSES+tclass] && class_strict[tclass];
          weighted_ready[tclass] = ready_soon[lane*NUM_CLASSES+tclass] && !class_strict[tclass]
                                 && class_funded[lane*NUM_CLASSES+tclass];
        end

        // Wait for a busy strict list rather than serve a class below it
        strict_pick   = class_highest(strict_work);
        weighted_pick = class_after(weighted_ready, class_last[lane]);
        lane_pick_valid[lane]  <= strict_pick.valid ? ready_soon[{LANE_W'(lane), strict_pick.tclass}]
                                                    : weighted_pick.valid;
        lane_pick_strict[lane] <= strict_pick.valid;
        lane_pick[lane]        <= strict_pick.valid ? strict_pick.tclass : weighted_pick.tclass;
      end
    end
  end

  // Double the class and port quanta until the largest among the children that take refills
  // reaches a quarter of the credit, so that refills which no other child needs do not hold
  // back a child with a small quantum. A list gets an attempt every four cycles, so a quarter
  // of the credit in each refill keeps up with it. Every child of a level is doubled alike.
  logic [SHIFT_W-1:0]                           refill_target;
  logic [NUM_LANES-1:0][SHIFT_W-1:0]            class_shift;
  logic [SHIFT_W-1:0]                           port_shift;
  logic [NUM_EQUEUES-1:0][QUANTUM_W-1:0]        class_refill_quantum;
  logic [NUM_LANES-1:0][QUANTUM_W-1:0]          port_refill_quantum;
  logic [NUM_LANES-1:0][QUANTUM_W-1:0]          port_refill_next;

  // Count a class or port quantum of zero as one byte, as a source quantum is counted, so that
  // a weighted child programmed with zero is still refilled
  logic [NUM_LANES-1:0][QUANTUM_W-1:0]   port_quantum_used;
  logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] class_quantum_used;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      port_quantum_used[lane] = (port_quantum[QUANTUM_W*lane+:QUANTUM_W] != '0)
                              ? port_quantum[QUANTUM_W*lane+:QUANTUM_W] : QUANTUM_W'(1);
    end
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      class_quantum_used[tclass] = (class_quantum[QUANTUM_W*tclass+:QUANTUM_W] != '0)
                                 ? class_quantum[QUANTUM_W*tclass+:QUANTUM_W] : QUANTUM_W'(1);
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      port_refill_next[lane] = shifted_quantum(port_quantum_used[lane], port_shift);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_target        <= '0;
      class_shift          <= '0;
      port_shift           <= '0;
      class_refill_quantum <= '0;
      port_refill_quantum  <= '0;
    end else begin
      logic [QUANTUM_W-1:0] port_largest;
      refill_target <= (top_bit(credit) > SHIFT_W'(2)) ? top_bit(credit) - SHIFT_W'(2) : '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [QUANTUM_W-1:0] class_largest;
        class_largest = '0;
        for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
          if (has_flows[lane*NUM_CLASSES+tclass] && !class_strict[tclass]) begin
            class_largest = class_largest | class_quantum_used[tclass];
          end
          class_refill_quantum[lane*NUM_CLASSES+tclass] <= shifted_quantum(
              class_quantum_used[tclass], class_shift[lane]);
        end
        class_shift[lane] <= quantum_shift(class_largest, refill_target);
      end
      port_largest = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_flows[lane] && lane_open[lane] && !port_strict[lane]) begin
          port_largest = port_largest | port_quantum_used[lane];
        end
      end
      port_shift          <= quantum_shift(port_largest, refill_target);
      port_refill_quantum <= port_refill_next;
    end
  end

  // Count a child whose refill is due in this cycle as funded, so a new round starts
  // without a bubble

  always_comb begin
    for (int index = 0; index < NUM_EQUEUES; index++) begin
      class_funded[index] = (class_deficit[index] > 0) || (class_refill[index/NUM_CLASSES]
          && (class_deficit[index] + deficit_t'(class_refill_quantum[index]) > 0));
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      port_funded[lane] = (port_deficit[lane] > 0) || (port_refill && port_refill_funds[lane]);
    end
  end

  // Port level: strict first, then deficit round robin
  logic [NUM_LANES-1:0] lane_ready;
  logic [NUM_LANES-1:0] strict_lanes;
  logic [NUM_LANES-1:0] weighted_lanes;
  lane_pick_t           strict_lane_pick;
  lane_pick_t           weighted_lane_pick;
  logic                 issue_valid;
  logic [   LANE_W-1:0] issue_lane;
  logic [ EQUEUE_W-1:0] issue_queue;
  logic [          1:0] slow_gap;

  // A strict lane waits while its class pick is held or one of its lists with work is busy
  logic [NUM_LANES-1:0] lane_busy;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_busy[lane] = 1'b0;
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        if (has_work[lane*NUM_CLASSES+tclass] && busy[lane*NUM_CLASSES+tclass]) lane_busy[lane] = 1'b1;
      end
      lane_ready[lane] = lane_pick_valid[lane] && ready_now[{LANE_W'(lane), lane_pick[lane]}]
                       && lane_open[lane];
      strict_lanes[lane] = (lane_pick_valid[lane] || lane_busy[lane]) && lane_open[lane]
                         && port_strict[lane];
      weighted_lanes[lane] = lane_ready[lane] && !port_strict[lane] && port_funded[lane];
    end
  end

  assign strict_lane_pick = lane_highest(strict_lanes);
  assign weighted_lane_pick = lane_after(weighted_lanes, port_last);
  assign issue_lane = strict_lane_pick.valid ? strict_lane_pick.lane : weighted_lane_pick.lane;
  assign issue_queue = {issue_lane, lane_pick[issue_lane]};
  assign issue_valid        = (strict_lane_pick.valid ? lane_ready[strict_lane_pick.lane]
                                                      : weighted_lane_pick.valid) && enable
                            && (!slow || (slow_gap == 2'(SLOW_GAP))) && !append_starved;

  // Hold the pick in a register. The list is busy from the pick on, so only the result of its
  // last attempt can move its head before the attempt is taken.
  logic                 load;
  logic [ADAPTER_W-1:0] held_source;
  logic [ADAPTER_W-1:0] held_successor;
  logic                 held_result;
  logic                 held_moves;
  logic                 held_cancel;
  logic [ADAPTER_W-1:0] request_source;
  logic                 issued;

  // Take the new head of a held list from its own successor register rather than from
  // head_next[result_queue], so that the outcome of the last attempt only steers a 2:1 select in
  // front of the bank choice
  assign held_result = held_valid && result_valid && (result_queue == held_queue);
  assign held_moves = held_result && ((result.action == LIST_REMOVE)
                                      || ((result.action == LIST_ROTATE) && (count[held_queue] > 1)));
  assign held_cancel = held_result && (result.action == LIST_REMOVE)
                     && (count[held_queue] == COUNT_W'(1));
  assign request_source = held_moves ? held_successor : held_source;
  assign issued = request_valid && request_ready;
  assign load = issue_valid && (!request_valid || request_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (load) begin
      held_valid <= 1'b1;
    end else if (issued || held_cancel) begin
      held_valid <= 1'b0;
    end
  end

  logic head_moves;
  logic head_pushed;

  assign head_moves = result_valid && (result_queue == issue_queue)
                    && ((result.action == LIST_REMOVE) || rotate);

  // Take a strict flow put at the head in the cycle of the pick. The list turns busy only in
  // the next cycle, so that append is not held back and the picked head is no longer the head.
  assign head_pushed = append && append_front && (append_queue == issue_queue);

  always_ff @(posedge clk) begin
    if (load) begin
      held_queue <= issue_queue;
      if (head_pushed) held_source <= append_source;
      else if (head_moves) held_source <= head_next[issue_queue];
      else held_source <= head[issue_queue];
    end else if (held_moves) begin
      held_source <= held_successor;
    end
  end

  assign request_valid = held_valid && !held_cancel;
  assign request_flow  = {held_queue, request_source};

  // Fetch the successor of an issued head. It returns two cycles after the issue, through the
  // pin flops of the pointer table, and in time for the outcome two cycles later. A rotation
  // that leaves two flows writes the pointer that an attempt issued in the same cycle reads, so
  // that write is forwarded.
  logic                 read_valid;
  logic                 read_use;
  logic [ EQUEUE_W-1:0] read_queue;
  logic                 read_forward;
  logic [ADAPTER_W-1:0] read_forward_data;
  logic                 fetch_valid;
  logic                 fetch_use;
  logic [ EQUEUE_W-1:0] fetch_queue;
  logic                 fetch_forward;
  logic [ADAPTER_W-1:0] forward_data;
  logic [  COUNT_W-1:0] issued_count;

  assign next_read         = issued;
  assign next_read_address = request_flow;
  assign issued_count      = (held_result && (result.action == LIST_REMOVE))
                           ? count[held_queue] - 1'b1 : count[held_queue];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid        <= 1'b0;
      read_use          <= 1'b0;
      read_queue        <= '0;
      read_forward      <= 1'b0;
      read_forward_data <= '0;
      fetch_valid       <= 1'b0;
      fetch_use         <= 1'b0;
      fetch_queue       <= '0;
      fetch_forward     <= 1'b0;
      forward_data      <= '0;
      slow_gap          <= '0;
    end else begin
      read_valid        <= issued;
      read_use          <= issued && (issued_count > 1);
      read_queue        <= held_queue;
      read_forward      <= next_write && (next_write_address == next_read_address);
      read_forward_data <= next_write_data;
      fetch_valid       <= read_valid;
      fetch_use         <= read_valid && read_use;
      fetch_queue       <= read_queue;
      fetch_forward     <= read_forward;
      forward_data      <= read_forward_data;
      if (load) slow_gap <= '0;
      else if (slow_gap != 2'(SLOW_GAP)) slow_gap <= slow_gap + 1'b1;
    end
  end

  // Follow head_next of the held list, with the pointer writes of this cycle in the order of
  // the list update below
  function automatic logic [ADAPTER_W-1:0] successor_after(logic [EQUEUE_W-1:0] queue);
    successor_after = head_next[queue];
    if (fetch_valid && fetch_use && (fetch_queue == queue)) begin
      successor_after = fetch_forward ? forward_data : next_read_data;
    end
    if (append && (append_queue == queue)) begin
      if (append_front) successor_after = head[queue];
      else if (count[queue] == COUNT_W'(1)) successor_after = append_source;
    end
  endfunction

  always_ff @(posedge clk) begin
    held_successor <= successor_after(load ? issue_queue : held_queue);
  end

  // Set a list aside once every flow in it has been refused in turn, so that a strict list
  // whose flows wait for their reservation cannot hold back the children below it
  logic result_missed;

  assign result_missed = result_valid && result.refused && (result.action == LIST_ROTATE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misses      <= '0;
      stalled     <= '0;
      retry_timer <= '0;
    end else begin
      retry_timer <= retry_timer + 1'b1;
      if (retry_timer == '1) stalled <= '0;

      // Try weighted lists again after any grant, because a flow that waited to open and
      // made them yield their quota may just have opened. Strict lists keep the timer.
      if (result_valid && result.granted) begin
        for (int index = 0; index < NUM_EQUEUES; index++) begin
          if (!class_strict[index%NUM_CLASSES] && !port_strict[index/NUM_CLASSES]) stalled[index] <= 1'b0;
        end
      end
      if (result_valid && result.granted) begin
        misses[result_queue] <= '0;
      end else if (result_missed) begin
        if (misses[result_queue] + 1'b1 >= count[result_queue]) begin
          misses[result_queue]  <= '0;
          stalled[result_queue] <= 1'b1;
        end else begin
          misses[result_queue] <= misses[result_queue] + 1'b1;
        end
      end
      if (append) stalled[append_queue] <= 1'b0;
    end
  end

  // Find the doublings that lift the largest source quantum of each list to the credit. A flow
  // with a larger quantum lowers them as soon as it is appended or tried, and a full turn of
  // the list, counted in attempts that move the head, raises them to what that turn found.
  logic [NUM_EQUEUES-1:0][SHIFT_W-1:0] turn_shift;
  logic [NUM_EQUEUES-1:0][COUNT_W-1:0] turn_visits;
  logic [    SHIFT_W-1:0]              result_turn_shift;
  logic                                result_moves;

  assign result_turn_shift = (result.fit < turn_shift[result_queue]) ? result.fit
                                                                     : turn_shift[result_queue];
  assign result_moves      = result.action != LIST_KEEP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_shift  <= '0;
      turn_shift  <= '{default: SHIFT_NONE};
      turn_visits <= '0;
    end else begin
      if (result_valid) begin
        if (result_moves && (turn_visits[result_queue] + 1'b1 >= count[result_queue])) begin
          if (result_turn_shift != SHIFT_NONE) list_shift[result_queue] <= result_turn_shift;
          turn_shift[result_queue]  <= SHIFT_NONE;
          turn_visits[result_queue] <= '0;
        end else begin
          if (result.fit < list_shift[result_queue]) list_shift[result_queue] <= result.fit;
          turn_shift[result_queue] <= result_turn_shift;
          if (result_moves) turn_visits[result_queue] <= turn_visits[result_queue] + 1'b1;
        end
      end

      // An append never meets a result of its own list
      if (append) begin
        if (count[append_queue] == '0) begin
          list_shift[append_queue]  <= (append_fit != SHIFT_NONE) ? append_fit : '0;
          turn_shift[append_queue]  <= SHIFT_NONE;
          turn_visits[append_queue] <= '0;
        end else begin
          if (append_fit < list_shift[append_queue]) list_shift[append_queue] <= append_fit;
          if (append_fit < turn_shift[append_queue]) turn_shift[append_queue] <= append_fit;
        end
      end
    end
  end

  // Update the lists
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head      <= '0;
      tail      <= '0;
      head_next <= '0;
      count     <= '0;
      busy      <= '0;
    end else begin
      if (fetch_valid && fetch_use) begin
        head_next[fetch_queue] <= fetch_forward ? forward_data : next_read_data;
      end
      if (result_valid) begin
        busy[result_queue] <= held_result && !held_cancel;
        if (result.action == LIST_REMOVE) begin
          head[result_queue]  <= head_next[result_queue];
          count[result_queue] <= count[result_queue] - 1'b1;
        end else if (rotate) begin
          head[result_queue] <= head_next[result_queue];
          tail[result_queue] <= head[result_queue];
        end
      end
      if (append && append_front) begin
        head[append_queue]      <= append_source;
        head_next[append_queue] <= head[append_queue];
        count[append_queue]     <= count[append_queue] + 1'b1;
      end else if (append) begin
        tail[append_queue]  <= append_source;
        count[append_queue] <= count[append_queue] + 1'b1;
        if (count[append_queue] == '0) head[append_queue] <= append_source;
        if (count[append_queue] == COUNT_W'(1)) head_next[append_queue] <= append_source;
      end
      if (load) busy[issue_queue] <= 1'b1;
    end
  end

  // Refill deficits when a weighted child can be picked and none that can has any left. A
  // child set aside keeps its deficit and takes every refill, because it still has flows
  // and the rounds it sits out count for it. It neither holds back nor starts a refill.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic any_positive;
      logic any_weighted;
      logic any_work;
      logic any_flows;
      any_positive = 1'b0;
      any_weighted = 1'b0;
      any_work     = 1'b0;
      any_flows    = 1'b0;
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        if (has_work[lane*NUM_CLASSES+tclass]) any_work = 1'b1;
        if (has_flows[lane*NUM_CLASSES+tclass]) any_flows = 1'b1;
        if (has_work[lane*NUM_CLASSES+tclass] && !class_strict[tclass]) begin
          any_weighted = 1'b1;
          if (class_deficit[lane*NUM_CLASSES+tclass] > 0) any_positive = 1'b1;
        end
      end
      class_refill[lane] = any_weighted && !any_positive;
      lane_work[lane]    = any_work;
      lane_flows[lane]   = any_flows;
    end
  end

  always_comb begin
    logic any_positive;
    logic any_weighted;
    any_positive = 1'b0;
    any_weighted = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_work[lane] && lane_open[lane] && !port_strict[lane]) begin
        any_weighted = 1'b1;
        if (port_deficit[lane] > 0) any_positive = 1'b1;
      end
    end
    port_refill = any_weighted && !any_positive;
  end

  // Stop refilling a child set aside for long at a quarter of the deficit range, so that its
  // deficit cannot wrap
  function automatic logic below_ceiling(deficit_t deficit);
    below_ceiling = deficit[DEFICIT_W-1] || !deficit[DEFICIT_W-2];
  endfunction

  // Charge each pick when it is made, so a later pick sees the picks still in flight, and
  // give the credit back to an attempt that grants nothing or is dropped
  logic [LANE_W-1:0] result_lane;
  logic [LANE_W-1:0] held_lane;
  logic              result_refund;

  assign result_lane   = result_queue[EQUEUE_W-1:CLASS_W];
  assign held_lane     = held_queue[EQUEUE_W-1:CLASS_W];
  assign result_refund = result_valid && !result.granted;

  // Credit given back by an outcome and a dropped pick in one cycle
  function automatic deficit_t credit_refund(logic outcome, logic dropped);
    credit_refund = '0;
    if (outcome && dropped) credit_refund = deficit_t'(credit) <<< 1;
    else if (outcome || dropped) credit_refund = deficit_t'(credit);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_deficit     <= '0;
      port_deficit      <= '0;
      port_refill_funds <= '0;
      class_last        <= '0;
      port_last         <= '0;
    end else begin
      for (int index = 0; index < NUM_EQUEUES; index++) begin
        deficit_t base_deficit;
        deficit_t refund;
        logic [CLASS_W-1:0] tclass;
        tclass = CLASS_W'(index % NUM_CLASSES);
        refund = credit_refund(result_refund && (result_queue == EQUEUE_W'(index)),
                               held_cancel && (held_queue == EQUEUE_W'(index)));
        base_deficit = class_deficit[index];
        if (class_refill[index/NUM_CLASSES] && below_ceiling(class_deficit[index])) begin
          base_deficit = base_deficit + deficit_t'(class_refill_quantum[index]);
        end

        // Select the charge of a pick last, because load settles late
        if (!has_flows[index] || class_strict[tclass]) begin
          class_deficit[index] <= '0;
        end else if (load && (issue_queue == EQUEUE_W'(index))) begin
          class_deficit[index] <= base_deficit + (refund - deficit_t'(credit));
        end else begin
          class_deficit[index] <= base_deficit + refund;
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        deficit_t base_deficit;
        deficit_t refund;
        deficit_t next_deficit;
        deficit_t picked_deficit;
        deficit_t quantum;
        deficit_t next_quantum;
        quantum      = deficit_t'(port_refill_quantum[lane]);
        next_quantum = deficit_t'(port_refill_next[lane]);
        refund = credit_refund(result_refund && (result_lane == LANE_W'(lane)),
                               held_cancel && (held_lane == LANE_W'(lane)));
        base_deficit = port_deficit[lane];
        if (port_refill && below_ceiling(port_deficit[lane])) base_deficit = base_deficit + quantum;
        next_deficit   = base_deficit + refund;
        picked_deficit = base_deficit + (refund - deficit_t'(credit));
        if (!lane_flows[lane] || !lane_open[lane] || port_strict[lane]) begin
          port_deficit[lane]      <= '0;
          port_refill_funds[lane] <= next_quantum != '0;
        end else if (load && (issue_lane == LANE_W'(lane))) begin
          port_deficit[lane]      <= picked_deficit;
          port_refill_funds[lane] <= picked_deficit + next_quantum > 0;
        end else begin
          port_deficit[lane]      <= next_deficit;
          port_refill_funds[lane] <= next_deficit + next_quantum > 0;
        end
      end
      if (load) begin
        port_last <= issue_lane;
        if (!lane_pick_strict[issue_lane]) class_last[issue_lane] <= lane_pick[issue_lane];
      end
    end
  end

endmodule

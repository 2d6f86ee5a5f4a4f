// Credit scheduler flow table bank

module bvx_ecs_flows
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [ CREDIT_W-1:0] credit,
    input logic [  SLOTS_W-1:0] packet_cells,
    input logic [DENSITY_STEPS-1:0][CHARGE_W-1:0] step_charge,
    input logic [QUANTUM_W-1:0] source_quantum,
    input logic [NUM_ADAPTERS*QUANTUM_W-1:0] source_weight,
    input logic [NUM_ADAPTERS-1:0] source_strict,
    input logic [NUM_ADAPTERS-1:0] peer_open,
    input logic [NUM_EQUEUES-1:0][SHIFT_W-1:0] list_shift,
    input logic [         15:0] flow_quota,
    input logic [  CLOCK_W-1:0] writeoff_clock,
    input logic [  CLOCK_W-1:0] writeoff_time,

    // Room left for a larger reservation
    input logic signed [  DELTA_W:0] buffer_room,
    input logic signed [  DELTA_W:0] open_room,
    input logic        [SLOTS_W-1:0] pending,
    input logic                      flows_waiting,
    input logic                      others_waiting,

    output logic init_done,

    // Operation in
    input logic     op_valid,
    input flow_op_t op,

    // Outcome
    output logic                       message_valid,
    output peer_message_t              message,
    output logic                       append_valid,
    output logic          [FLOW_W-1:0] append_flow,
    output logic                       append_strict,
    output logic          [SHIFT_W-1:0] append_fit,
    output logic                       result_valid,
    output list_result_t               result,
    output logic                       attempt_midway,
    output logic          [FLOW_W-1:0] attempt_midway_flow,
    output logic                       attempt_ending,
    output logic          [FLOW_W-1:0] attempt_flow,
    output logic                       delta_valid,
    output flow_delta_t                delta,
    output logic                       status_stale,

    // Shaper charges for the bytes and cells the flow is expected to bring
    output logic                            charge_valid,
    output logic        [       LANE_W-1:0] charge_lane,
    output logic signed [BYTE_CHARGE_W-1:0] charge_bytes,
    output logic signed [CELL_CHARGE_W-1:0] charge_cells
);

  localparam int unsigned ENTRY_W = $bits(flow_entry_t);

  // Saturated cell count a - b, zero when b is ahead
  function automatic logic [SLOTS_W-1:0] cells_between(logic [TOTAL_W-1:0] a,
                                                       logic [TOTAL_W-1:0] b);
    logic [TOTAL_W-1:0] difference;
    difference = a - b;
    if (difference[TOTAL_W-1]) cells_between = '0;
    else if (difference[TOTAL_W-2:SLOTS_W] != '0) cells_between = '1;
    else cells_between = difference[SLOTS_W-1:0];
  endfunction

  // Bytes of a modular difference, zero when negative and saturated above
  function automatic logic [EXPECT_W-1:0] bytes_left(logic [TOTAL_W-1:0] difference);
    if (difference[TOTAL_W-1]) bytes_left = '0;
    else if (difference[TOTAL_W-2:EXPECT_W] != '0) bytes_left = '1;
    else bytes_left = difference[EXPECT_W-1:0];
  endfunction

  function automatic logic [SLOTS_W-1:0] min_slots(logic [SLOTS_W-1:0] a, logic [SLOTS_W-1:0] b);
    min_slots = (a < b) ? a : b;
  endfunction

  function automatic logic [TOTAL_W-1:0] newer(logic [TOTAL_W-1:0] offered,
                                               logic [TOTAL_W-1:0] kept);
    newer = total_ahead(offered, kept) ? offered : kept;
  endfunction

  // Table RAM and initialization
  logic                          ram_write;
  logic        [BANK_ADDR_W-1:0] ram_write_address;
  logic        [    ENTRY_W-1:0] ram_write_data;
  logic        [    ENTRY_W-1:0] ram_read_data;
  logic        [BANK_ADDR_W-1:0] init_address;
  flow_entry_t                   raw_entry;

  // Read the table straight from the operation choice into the pin flops of the wrapper, which
  // take the place of an operation register, so that every macro pin is driven by a flop
  bvx_ram_1r1w #(
      .DEPTH(BANK_FLOWS),
      .WIDTH(ENTRY_W),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .write(ram_write),
      .write_address(ram_write_address),
      .write_data(ram_write_data),
      .read(op_valid),
      .read_address(op.flow[FLOW_W-1:BANK_SEL_W]),
      .read_data(ram_read_data)
  );

  assign raw_entry = flow_entry_t'(ram_read_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_address <= '0;
      init_done    <= 1'b0;
    end else if (!init_done) begin
      init_address <= init_address + 1'b1;
      if (init_address == BANK_ADDR_W'(BANK_FLOWS - 1)) init_done <= 1'b1;
    end
  end

  // Quantum settings
  logic [QUANTUM_W-1:0] default_quantum;
  logic [  SHIFT_W-1:0] credit_log;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      default_quantum <= '0;
      credit_log      <= '0;
    end else begin
      default_quantum <= (source_quantum != '0) ? source_quantum : QUANTUM_W'(1);
      credit_log      <= top_bit(credit);
    end
  end

  // Pipeline registers
  logic                           p0_valid;
  flow_op_t                       p0_op;
  logic                           p1_from_p2;
  logic                           p1_from_w0;
  logic                           p1_from_w1;
  logic                           p1_valid;
  flow_op_t                       p1_op;
  logic                           p2_valid;
  flow_op_e                       p2_kind;
  logic         [     FLOW_W-1:0] p2_flow;
  flow_report_t                   p2_report;
  flow_credit_t                   p2_raw_credit;
  logic                           p2_advanced;
  logic         [    TOTAL_W-1:0] p2_queued_aged;
  logic         [    TOTAL_W-1:0] p2_sent_aged;
  logic         [    SLOTS_W-1:0] p2_queued_unarrived;
  logic         [    TOTAL_W-1:0] p2_unarrived_bytes;
  logic                           p2_sent_arrived;
  logic         [  QUANTUM_W-1:0] p2_quantum;
  logic         [   CREDIT_W-1:0] p2_charge;
  logic                           p2_strict;
  logic                           p2_peer_open;
  logic                           p2_clear;
  logic         [    TOTAL_W-1:0] p2_spent;
  logic         [   EXPECT_W-1:0] p2_queued_left;
  logic    [ARRIVAL_BYTES_W-1:0] p2_arrival_bytes;
  logic    [ARRIVAL_CELLS_W-1:0] p2_arrival_cells;
  logic                           p2_from_w0;
  logic                           p2_from_w1;
  logic                           p2_from_w2;

  // Written entries not yet visible to a read
  logic                           w0_valid;
  logic         [BANK_ADDR_W-1:0] w0_address;
  flow_entry_t                    w0_entry;
  logic                           w1_valid;
  logic         [BANK_ADDR_W-1:0] w1_address;
  flow_entry_t                    w1_entry;
  flow_credit_t                   w2_credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p0_valid <= 1'b0;
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      p0_valid <= op_valid;
      p1_valid <= p0_valid;
      p2_valid <= p1_valid;
    end
  end

  // Hold the operation while its read is in the pin flops, and compare its address with the
  // writes that will be in p2, w0 and w1 when it reaches stage one
  logic [BANK_ADDR_W-1:0] p0_address;
  logic [BANK_ADDR_W-1:0] p2_address;

  assign p0_address = p0_op.flow[FLOW_W-1:BANK_SEL_W];
  assign p2_address = p2_flow[FLOW_W-1:BANK_SEL_W];

  always_ff @(posedge clk) begin
    if (op_valid) p0_op <= op;
    if (p0_valid) begin
      p1_op      <= p0_op;
      p1_from_p2 <= p1_valid && (p1_op.flow == p0_op.flow);
      p1_from_w0 <= p2_valid && (p2_address == p0_address);
      p1_from_w1 <= w0_valid && (w0_address == p0_address);
    end
  end

  // Stage one: forward report fields and apply reported and arrived totals
  logic         [BANK_ADDR_W-1:0] p1_address;
  flow_report_t                   p1_stored;
  flow_report_t                   p1_report;
  logic                           p1_advanced;
  logic         [    TOTAL_W-1:0] p1_accounted;
  logic         [    CLOCK_W-1:0] p1_mark_age;

  assign p1_accounted = p1_stored.arrived_bytes + p1_stored.written_off;
  assign p1_mark_age  = writeoff_clock - p1_stored.mark_time;

  assign p1_address   = p1_op.flow[FLOW_W-1:BANK_SEL_W];

  // Look up the weight and strict bit of the source
  logic [ADAPTER_W-1:0] p1_source;
  logic [QUANTUM_W-1:0] p1_weight;

  assign p1_source = p1_op.flow[ADAPTER_W-1:0];
  assign p1_weight = source_weight[QUANTUM_W*p1_source+:QUANTUM_W];

  // Charge each grant the credit halved by the doublings of the flow's list
  logic [CREDIT_W-1:0] p1_charge;

  assign p1_charge = credit >> list_shift[flow_queue(p1_op.flow)];

  always_comb begin
    if (p1_from_p2) p1_stored = p2_report;
    else if (p1_from_w0) p1_stored = w0_entry.report;
    else if (p1_from_w1) p1_stored = w1_entry.report;
    else p1_stored = raw_entry.report;
  end

  always_comb begin
    p1_report   = p1_stored;
    p1_advanced = 1'b0;
    case (p1_op.kind)
      OP_STATUS: begin
        p1_report.queued_bytes = newer(p1_op.queued_bytes, p1_stored.queued_bytes);
        p1_report.queued_cells = newer(p1_op.queued_cells, p1_stored.queued_cells);
        p1_report.sent_bytes = newer(p1_op.sent_bytes, p1_stored.sent_bytes);
        p1_report.aged_bytes = newer(p1_op.aged_bytes, p1_stored.aged_bytes);
        p1_report.port = p1_op.port;
        p1_advanced = total_ahead(p1_op.queued_bytes, p1_stored.queued_bytes) ||
            total_ahead(p1_op.queued_cells, p1_stored.queued_cells) ||
            total_ahead(p1_op.sent_bytes, p1_stored.sent_bytes) ||
            total_ahead(p1_op.aged_bytes, p1_stored.aged_bytes);
      end
      OP_ARRIVAL: begin
        p1_report.arrived_bytes = p1_stored.arrived_bytes + TOTAL_W'(p1_op.bytes);
        p1_report.arrived_cells = p1_stored.arrived_cells + TOTAL_W'(p1_op.cells);
      end
      OP_WALK: begin
        if (p1_op.clear) begin
          p1_report = '0;
        end else if (p1_stored.mark_valid) begin
          if (p1_mark_age >= writeoff_time) begin
            p1_report.mark_valid = 1'b0;
            if (total_ahead(p1_stored.mark_sent, p1_accounted)) begin
              p1_report.written_off = p1_stored.mark_sent - p1_stored.arrived_bytes;
            end
          end
        end else if (total_ahead(p1_stored.sent_bytes, p1_accounted)) begin
          p1_report.mark_valid = 1'b1;
          p1_report.mark_sent  = p1_stored.sent_bytes;
          p1_report.mark_time  = writeoff_clock;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_kind <= p1_op.kind;
      p2_flow <= p1_op.flow;
      p2_report <= p1_report;
      p2_raw_credit <= raw_entry.credit;
      p2_advanced <= p1_advanced;
      p2_queued_aged <= p1_report.queued_bytes + p1_report.aged_bytes;
      p2_sent_aged <= p1_report.sent_bytes + p1_report.aged_bytes;
      p2_queued_unarrived <= cells_between(p1_report.queued_cells, p1_report.arrived_cells);
      p2_unarrived_bytes <= p1_report.queued_bytes - p1_report.arrived_bytes;
      p2_quantum <= (p1_weight != '0) ? p1_weight : default_quantum;
      p2_charge <= p1_charge;
      p2_strict <= source_strict[p1_source];
      p2_peer_open <= peer_open[p1_source];
      p2_clear <= (p1_op.kind == OP_WALK) && p1_op.clear;
      p2_sent_arrived <= !total_ahead(
          p1_report.sent_bytes, p1_report.arrived_bytes + p1_report.written_off
      );
      p2_spent <= p1_report.aged_bytes + p1_report.arrived_bytes + p1_report.written_off;
      p2_queued_left <= bytes_left(
          p1_report.queued_bytes - p1_report.arrived_bytes - p1_report.written_off
      );
      p2_arrival_bytes <= (p1_op.kind == OP_ARRIVAL) ? p1_op.bytes : '0;
      p2_arrival_cells <= (p1_op.kind == OP_ARRIVAL) ? p1_op.cells : '0;
      p2_from_w0 <= p2_valid && (p2_address == p1_address);
      p2_from_w1 <= w0_valid && (w0_address == p1_address);
      p2_from_w2 <= w1_valid && (w1_address == p1_address);
    end
  end

  // Stage two: forward credit fields. Stage one compares the addresses of the writes that
  // will be in w0, w1 and w2, so no compare sits in front of the credit arithmetic.
  flow_credit_t stored;

  always_comb begin
    if (p2_from_w0) stored = w0_entry.credit;
    else if (p2_from_w1) stored = w1_entry.credit;
    else if (p2_from_w2) stored = w2_credit;
    else stored = p2_raw_credit;
  end

  // Compare totals
  logic               active;
  logic               still_active;
  logic [TOTAL_W-1:0] granted_next;
  logic [SLOTS_W-1:0] echo_unarrived;

  assign granted_next   = stored.granted_bytes + TOTAL_W'(credit);
  assign active         = total_ahead(p2_queued_aged, stored.granted_bytes);
  assign still_active   = total_ahead(p2_queued_aged, granted_next);
  assign echo_unarrived = cells_between(stored.echo_cells, p2_report.arrived_cells);

  // Size a grant. Compare the new reservation with the room plus the flow's own reservation,
  // less the change still being added, so that no subtraction follows the minimum.
  logic                      opening;
  logic        [SLOTS_W-1:0] grant_cells;
  logic        [  SLOTS_W:0] grant_slots_sum;
  logic        [SLOTS_W-1:0] grant_slots;
  logic        [SLOTS_W-1:0] grant_reservation;
  logic signed [  DELTA_W:0] room_offset;
  logic signed [  DELTA_W:0] grant_room;
  logic                      quota_reached;
  logic                      grant_fits;
  logic                      grant_issued;
  logic                      passed;

  assign opening = !stored.open;
  assign grant_cells = SLOTS_W'(step_charge[stored.density]);
  assign grant_slots_sum = (opening ? {1'b0, packet_cells} : {1'b0, stored.credit_slots})
                         + {1'b0, grant_cells};
  assign grant_slots = grant_slots_sum[SLOTS_W] ? '1 : grant_slots_sum[SLOTS_W-1:0];
  assign grant_reservation = min_slots(grant_slots, p2_queued_unarrived);
  assign room_offset = $signed(
      (DELTA_W + 1)'(stored.reservation)
  ) - $signed(
      (DELTA_W + 1)'(pending)
  );
  assign grant_room = (opening ? open_room : buffer_room) + room_offset;
  // A flow that closed at its quota yields its next turn to a flow waiting to open, so that
  // grants which only repay its overdraft do not come ahead of that opening
  logic quota_spent;
  logic quota_yield;

  assign quota_spent = stored.taken >= TAKEN_W'(flow_quota);
  assign quota_yield = !stored.open && quota_spent && others_waiting;
  assign quota_reached = quota_spent && (stored.open ? flows_waiting : others_waiting);
  // Compare both operands of the minimum with the room, which keeps the minimum off this path
  assign grant_fits = ($signed((DELTA_W + 1)'(grant_slots)) <= grant_room)
                    || ($signed((DELTA_W + 1)'(p2_queued_unarrived)) <= grant_room);
  assign grant_issued = (p2_kind == OP_GRANT) && active && !passed && !quota_reached && grant_fits
                      && p2_peer_open;

  // Find the bytes per cell of the data still to arrive, rounded down to a step so that the
  // cells of a grant are never underestimated on average
  logic [DENSITY_W-1:0] density_next;

  always_comb begin
    density_next = '0;
    for (int step = 1; step < DENSITY_STEPS; step++) begin
      if (!p2_unarrived_bytes[TOTAL_W-1]
          && (p2_unarrived_bytes >= TOTAL_W'(p2_queued_unarrived) * TOTAL_W'(DENSITY_BYTES[step]))) begin
        density_next = DENSITY_W'(step);
      end
    end
  end

  // Size an echo raise
  logic               raise_wanted;
  logic [SLOTS_W-1:0] raise_reservation;
  logic               raise_issued;

  assign raise_wanted = (p2_kind == OP_STATUS) && stored.open && total_ahead(
      p2_report.queued_cells, stored.echo_cells
  );
  assign raise_reservation = min_slots(stored.credit_slots, p2_queued_unarrived);
  assign raise_issued = raise_wanted && ($signed(
      (DELTA_W + 1)'(raise_reservation)
  ) <= buffer_room + room_offset);

  // Reservation left by each kind of operation, and whether the flow closes
  logic               closes_granted;
  logic               closes_kept;
  logic [SLOTS_W-1:0] arrival_slots;
  logic [SLOTS_W-1:0] arrival_reservation;
  logic [SLOTS_W-1:0] kept_reservation;

  assign closes_granted = p2_sent_arrived && !total_ahead(granted_next, p2_sent_aged);
  assign closes_kept = p2_sent_arrived && !total_ahead(stored.granted_bytes, p2_sent_aged);
  assign arrival_slots = (stored.credit_slots > SLOTS_W'(p2_arrival_cells))
                       ? stored.credit_slots - SLOTS_W'(p2_arrival_cells) : '0;
  assign arrival_reservation = min_slots(arrival_slots, echo_unarrived);
  assign kept_reservation = min_slots(stored.credit_slots, echo_unarrived);

  // Advance the source deficit. A weighted flow whose deficit is not positive is passed over
  // with its quantum added. A deficit left below the floor by a larger charge is raised to the
  // floor first, because the rounds that its list now skips would have refilled it.
  logic signed [SOURCE_DEFICIT_W-1:0] deficit_charged;
  logic signed [SOURCE_DEFICIT_W-1:0] deficit_refilled;
  logic signed [SOURCE_DEFICIT_W-1:0] deficit_passed;
  logic signed [SOURCE_DEFICIT_W-1:0] deficit_floor;
  logic signed [SOURCE_DEFICIT_W-1:0] deficit_raised;
  logic                               turn_over;

  assign deficit_charged  = $signed(stored.deficit) - $signed(SOURCE_DEFICIT_W'(p2_charge));
  assign deficit_refilled = deficit_charged + $signed(SOURCE_DEFICIT_W'(p2_quantum));
  assign deficit_floor    = -$signed(SOURCE_DEFICIT_W'(p2_charge));
  assign deficit_raised   = ($signed(stored.deficit) < deficit_floor) ? deficit_floor
                                                                      : $signed(stored.deficit);
  assign deficit_passed   = deficit_raised + $signed(SOURCE_DEFICIT_W'(p2_quantum));
  assign turn_over        = (deficit_charged <= 0);
  assign passed           = !p2_strict && ($signed(stored.deficit) <= 0);

  // Doublings that lift the flow's quantum to the credit, which set the charge of its list
  logic [SHIFT_W-1:0] fit;

  assign fit = p2_strict ? SHIFT_NONE : quantum_shift(p2_quantum, credit_log);

  // Apply the operation
  flow_credit_t credit_next;
  flow_credit_t credit_done;
  logic         closing;
  logic         answer;
  logic         append;
  list_action_e action;

  always_comb begin
    credit_next = stored;
    answer      = 1'b0;
    append      = 1'b0;
    action      = LIST_ROTATE;
    case (p2_kind)
      OP_GRANT: begin
        if (quota_yield) credit_next.taken = '0;
        if (!active) begin
          action             = LIST_REMOVE;
          credit_next.listed = 1'b0;
        end else if (passed) begin
          credit_next.deficit = deficit_passed;
        end else if (grant_issued) begin
          credit_next.granted_bytes = granted_next;
          credit_next.echo_cells    = p2_report.queued_cells;
          credit_next.credit_slots  = grant_slots;
          credit_next.open          = 1'b1;
          if (opening) credit_next.taken = TAKEN_W'(credit);
          else if (stored.taken < TAKEN_W'(flow_quota))
            credit_next.taken = stored.taken + TAKEN_W'(credit);
          if (p2_strict) begin
            action = LIST_KEEP;
          end else if (!turn_over) begin
            action              = LIST_KEEP;
            credit_next.deficit = deficit_charged;
          end else if (deficit_refilled < deficit_floor) begin
            credit_next.deficit = deficit_floor;
          end else begin
            credit_next.deficit = deficit_refilled;
          end
          if (!still_active) begin
            action             = LIST_REMOVE;
            credit_next.listed = 1'b0;
          end
        end
      end
      OP_STATUS: begin
        credit_next.density = density_next;
        if (raise_issued) begin
          credit_next.echo_cells = p2_report.queued_cells;
        end
        if (!stored.listed && active) begin
          append              = 1'b1;
          credit_next.listed  = 1'b1;
          credit_next.deficit = SOURCE_DEFICIT_W'(p2_quantum);
        end
        answer = total_ahead(stored.granted_bytes, p2_sent_aged);
      end
      OP_ARRIVAL: begin
        credit_next.credit_slots = arrival_slots;
      end
      OP_WALK: begin
        answer = stored.open && total_ahead(stored.granted_bytes, p2_sent_aged);
        if (p2_clear) begin
          credit_next        = '0;
          credit_next.listed = stored.listed;
          answer             = 1'b0;
        end
      end
      default: ;
    endcase
  end

  // Expect the smaller of the credit not yet spent and the bytes reported queued, so a grant
  // to a sparse flow is charged only the bytes that it will bring. Both outcomes of the grant
  // are sized side by side and grant_issued chooses at the end.
  logic [EXPECT_W-1:0] credit_left;
  logic [EXPECT_W-1:0] credit_left_granted;
  logic [EXPECT_W-1:0] left_if_kept;
  logic                all_queued_if_kept;
  logic                all_queued_if_granted;
  logic [EXPECT_W-1:0] bytes_if_kept;
  logic [EXPECT_W-1:0] bytes_if_granted;
  logic [EXPECT_W-1:0] expected_bytes;

  assign credit_left = bytes_left(stored.granted_bytes - p2_spent);
  assign credit_left_granted = bytes_left(granted_next - p2_spent);
  assign left_if_kept = p2_clear ? '0 : credit_left;
  assign all_queued_if_kept = p2_queued_left <= left_if_kept;
  assign all_queued_if_granted = p2_queued_left <= credit_left_granted;
  assign bytes_if_kept = all_queued_if_kept ? p2_queued_left : left_if_kept;
  assign bytes_if_granted = all_queued_if_granted ? p2_queued_left : credit_left_granted;
  assign expected_bytes = grant_issued ? bytes_if_granted : bytes_if_kept;

  // Count the cells the same way, at the flow's density while credit is the limit
  function automatic logic [SLOTS_W-1:0] cells_expected(logic [EXPECT_W-1:0] bytes, logic all_queued,
                                                        logic [SLOTS_W:0] cells_added,
                                                        logic [SLOTS_W-1:0] unarrived);
    if (bytes == '0) cells_expected = '0;
    else if (all_queued) cells_expected = unarrived;
    else if (cells_added[SLOTS_W]) cells_expected = unarrived;
    else cells_expected = min_slots(cells_added[SLOTS_W-1:0], unarrived);
  endfunction

  logic [SLOTS_W-1:0] cells_kept;
  logic [SLOTS_W-1:0] expected_cells;

  assign cells_kept = (stored.expected_cells > SLOTS_W'(p2_arrival_cells))
                    ? stored.expected_cells - SLOTS_W'(p2_arrival_cells) : '0;
  assign expected_cells = grant_issued
      ? cells_expected(bytes_if_granted, all_queued_if_granted, {1'b0, cells_kept} + {1'b0, grant_cells},
                       p2_queued_unarrived)
      : cells_expected(bytes_if_kept, all_queued_if_kept, {1'b0, cells_kept}, p2_queued_unarrived);

  // Close a flow that has nothing left in flight
  logic               reservation_cleared;
  logic [SLOTS_W-1:0] reservation_done;

  assign closing = grant_issued ? closes_granted : stored.open && closes_kept;
  assign reservation_cleared = grant_issued ? closes_granted : !stored.open || closes_kept || p2_clear;

  // Select the reservation and its change, each change formed beside its candidate
  logic [DELTA_W-1:0] reservation_change;

  always_comb begin
    if (reservation_cleared) begin
      reservation_done   = '0;
      reservation_change = -DELTA_W'(stored.reservation);
    end else if (grant_issued) begin
      reservation_done   = grant_reservation;
      reservation_change = DELTA_W'(grant_reservation) - DELTA_W'(stored.reservation);
    end else if (raise_issued) begin
      reservation_done   = raise_reservation;
      reservation_change = DELTA_W'(raise_reservation) - DELTA_W'(stored.reservation);
    end else if (p2_kind == OP_ARRIVAL) begin
      reservation_done   = arrival_reservation;
      reservation_change = DELTA_W'(arrival_reservation) - DELTA_W'(stored.reservation);
    end else begin
      reservation_done   = kept_reservation;
      reservation_change = DELTA_W'(kept_reservation) - DELTA_W'(stored.reservation);
    end
  end

  always_comb begin
    credit_done = credit_next;
    if (closing) begin
      credit_done.open         = 1'b0;
      credit_done.credit_slots = '0;
    end
    credit_done.reservation    = reservation_done;
    credit_done.expected_bytes = expected_bytes;
    credit_done.expected_cells = expected_cells;
  end

  // Write back
  assign ram_write         = !init_done || p2_valid;
  assign ram_write_address = init_done ? p2_address : init_address;
  assign ram_write_data    = init_done ? {p2_report, credit_done} : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w0_valid <= 1'b0;
      w1_valid <= 1'b0;
    end else begin
      w0_valid <= p2_valid;
      w1_valid <= w0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      w0_address <= p2_address;
      w0_entry   <= flow_entry_t'({p2_report, credit_done});
    end
    if (w0_valid) begin
      w1_address <= w0_address;
      w1_entry   <= w0_entry;
    end
    if (w1_valid) w2_credit <= w1_entry.credit;
  end

  // Tell the lists two cycles and a cycle ahead which attempt returns
  assign attempt_midway      = p1_valid && (p1_op.kind == OP_GRANT);
  assign attempt_midway_flow = p1_op.flow;
  assign attempt_ending      = p2_valid && (p2_kind == OP_GRANT);
  assign attempt_flow        = p2_flow;

  // Stage three: report the outcome
  logic was_waiting;
  logic now_waiting;

  assign was_waiting = stored.listed && !stored.open;
  assign now_waiting = credit_done.listed && !credit_done.open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      message_valid <= 1'b0;
      append_valid  <= 1'b0;
      result_valid  <= 1'b0;
      delta_valid   <= 1'b0;
      status_stale  <= 1'b0;
    end else begin
      message_valid <= p2_valid && (grant_issued || answer) && p2_peer_open;
      append_valid  <= p2_valid && append;
      result_valid  <= p2_valid && (p2_kind == OP_GRANT);
      delta_valid   <= p2_valid;
      status_stale  <= p2_valid && (p2_kind == OP_STATUS) && !p2_advanced;
    end
  end

  peer_message_t grant_message;

  always_comb begin
    grant_message                  = '0;
    grant_message.peer             = p2_flow[ADAPTER_W-1:0];
    grant_message.message.msg_type = MSG_GRANT;
    grant_message.message.port     = p2_report.port;
    grant_message.message.tclass   = p2_flow[ADAPTER_W+:CLASS_W];
    grant_message.message.total0   = credit_done.granted_bytes;
    grant_message.message.total1   = credit_done.echo_cells;
  end

  // Split the growth of the reservation by kind for the room sum
  logic [SLOTS_W-1:0] reservation_growth;

  assign reservation_growth = reservation_change[DELTA_W-1] ? '0 : SLOTS_W'(reservation_change);

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      message           <= grant_message;
      append_flow       <= p2_flow;
      append_strict     <= p2_strict;
      append_fit        <= fit;
      result.flow       <= p2_flow;
      result.action     <= action;
      result.refused    <= active && !passed && !grant_issued;
      result.granted    <= grant_issued;
      result.fit        <= fit;
      delta.out_queue   <= flow_queue(p2_flow);
      delta.reservation <= reservation_change;
      delta.grant_growth <= (p2_kind == OP_GRANT) ? reservation_growth : '0;
      delta.other_growth <= (p2_kind == OP_GRANT) ? '0 : reservation_growth;
      delta.waiting     <= 2'(now_waiting) - 2'(was_waiting);
    end
  end

  // Charge the shapers with the change in what the flow is expected to bring. A cell that
  // arrives beyond the expectation is charged on arrival.
  logic                      p3_valid;
  logic [      LANE_W-1:0] p3_lane;
  logic [    EXPECT_W-1:0] p3_bytes_before;
  logic [    EXPECT_W-1:0] p3_bytes_after;
  logic [ARRIVAL_BYTES_W-1:0] p3_arrival_bytes;
  logic [     SLOTS_W-1:0] p3_cells_before;
  logic [     SLOTS_W-1:0] p3_cells_after;
  logic [ARRIVAL_CELLS_W-1:0] p3_arrival_cells;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_valid     <= 1'b0;
      charge_valid <= 1'b0;
    end else begin
      p3_valid     <= p2_valid;
      charge_valid <= p3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      p3_lane          <= p2_flow[FLOW_W-1-:LANE_W];
      p3_bytes_before  <= stored.expected_bytes;
      p3_bytes_after   <= expected_bytes;
      p3_arrival_bytes <= p2_arrival_bytes;
      p3_cells_before  <= stored.expected_cells;
      p3_cells_after   <= expected_cells;
      p3_arrival_cells <= p2_arrival_cells;
    end
    if (p3_valid) begin
      charge_lane  <= p3_lane;
      charge_bytes <= $signed({2'b00, p3_bytes_after}) - $signed({2'b00, p3_bytes_before})
                    + $signed(BYTE_CHARGE_W'(p3_arrival_bytes));
      charge_cells <= $signed({2'b00, p3_cells_after}) - $signed({2'b00, p3_cells_before})
                    + $signed(CELL_CHARGE_W'(p3_arrival_cells));
    end
  end

endmodule

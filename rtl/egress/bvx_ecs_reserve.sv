// Credit scheduler reservation and throttling

module bvx_ecs_reserve
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input config_t cfg,

    // Buffer occupancy in slots
    input logic [NUM_EQUEUES-1:0][ECOUNT_W-1:0] queue_slots,
    input logic [   ECOUNT_W-1:0]               total_slots,

    // Slots held back for lossless multicast permits
    input logic [    SLOTS_W-1:0]               permit_slots,

    // Changes from the flow table banks
    input logic        [FLOW_BANKS-1:0] delta_valid,
    input flow_delta_t [FLOW_BANKS-1:0] delta,

    // Room and throttling
    output logic signed [      DELTA_W:0] buffer_room,
    output logic signed [      DELTA_W:0] open_room,
    output logic        [    SLOTS_W-1:0] pending,
    output logic                          flows_waiting,
    output logic                          others_waiting,
    output logic        [NUM_EQUEUES-1:0] queue_open,
    output logic                          slow,
    output logic                          stop
);

  localparam int unsigned SUM_W = DELTA_W + 1;

  logic [    SLOTS_W-1:0]              reserved_total;
  logic [NUM_EQUEUES-1:0][SLOTS_W-1:0] reserved_queue;
  logic [  WAITING_W-1:0]              waiting;
  logic [    SLOTS_W-1:0]              committed;
  logic [    SLOTS_W-1:0]              reserved_next;
  logic [  WAITING_W-1:0]              waiting_next;

  // Sum the bank changes in pairs, then the pairs
  localparam int unsigned PAIRS = FLOW_BANKS / 2;

  logic [PAIRS-1:0][SLOTS_W-1:0] pair_change;
  logic [SLOTS_W-1:0]            bank_change;
  logic [SLOTS_W-1:0]            grant_growth;
  logic [SLOTS_W-1:0]            other_growth;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_change[pair] = '0;
      for (int bank = 2 * pair; bank < 2 * pair + 2; bank++) begin
        if (delta_valid[bank]) pair_change[pair] = pair_change[pair] + SLOTS_W'(delta[bank].reservation);
      end
    end
    bank_change = '0;
    for (int pair = 0; pair < PAIRS; pair++) bank_change = bank_change + pair_change[pair];
    reserved_next = reserved_total + bank_change;

    waiting_next = waiting;
    for (int bank = 0; bank < FLOW_BANKS; bank++) begin
      if (delta_valid[bank]) waiting_next = waiting_next + WAITING_W'(delta[bank].waiting);
    end
  end

  // Growth still being added. At most one bank grows by a grant and one by other work in a
  // cycle, so an OR across the banks takes the place of a sum.
  always_comb begin
    grant_growth = '0;
    other_growth = '0;
    for (int bank = 0; bank < FLOW_BANKS; bank++) begin
      if (delta_valid[bank]) begin
        grant_growth = grant_growth | delta[bank].grant_growth;
        other_growth = other_growth | delta[bank].other_growth;
      end
    end
  end

  assign pending = grant_growth + other_growth;

  // Keep the totals and the room under the buffer size and the stop threshold. The change
  // still being added is left to the banks, which take it off beside their own sums.
  logic [SLOTS_W-1:0] committed_next;

  assign committed_next = SLOTS_W'(total_slots) + reserved_next;

  // Open flows only under the stop threshold and never beyond the buffer, both less the
  // permit slots
  logic signed [DELTA_W:0] buffer_limit;
  logic signed [DELTA_W:0] open_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_limit <= '0;
      open_limit   <= '0;
    end else begin
      buffer_limit <= $signed(SUM_W'(EGR_SLOTS)) - $signed(SUM_W'(permit_slots));
      if (cfg.ecs_stop_threshold < ECOUNT_W'(EGR_SLOTS)) begin
        open_limit <= $signed(SUM_W'(cfg.ecs_stop_threshold)) - $signed(SUM_W'(permit_slots));
      end else begin
        open_limit <= $signed(SUM_W'(EGR_SLOTS)) - $signed(SUM_W'(permit_slots));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_total <= '0;
      waiting        <= '0;
      committed      <= '0;
      buffer_room    <= '0;
      open_room      <= '0;
    end else begin
      reserved_total <= reserved_next;
      waiting        <= waiting_next;
      committed      <= committed_next;
      buffer_room    <= buffer_limit - $signed(SUM_W'(committed_next));
      open_room      <= open_limit - $signed(SUM_W'(committed_next));
    end
  end

  // Keep the per-queue reservations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_queue <= '0;
    end else begin
      for (int index = 0; index < NUM_EQUEUES; index++) begin
        logic [SLOTS_W-1:0] sum;
        sum = reserved_queue[index];
        for (int bank = 0; bank < FLOW_BANKS; bank++) begin
          if (delta_valid[bank] && (delta[bank].out_queue == EQUEUE_W'(index))) begin
            sum = sum + SLOTS_W'(delta[bank].reservation);
          end
        end
        reserved_queue[index] <= sum;
      end
    end
  end

  // Compare queues with their threshold
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_open <= '0;
    end else begin
      for (int index = 0; index < NUM_EQUEUES; index++) begin
        queue_open[index] <= (SUM_W'(queue_slots[index]) + SUM_W'(reserved_queue[index]))
                           < SUM_W'(cfg.ecs_queue_threshold);
      end
    end
  end

  assign flows_waiting = (waiting != '0);
  assign others_waiting = (waiting > WAITING_W'(1));
  assign slow = committed >= SLOTS_W'(cfg.ecs_slow_threshold);
  assign stop = committed >= SLOTS_W'(cfg.ecs_stop_threshold);

endmodule

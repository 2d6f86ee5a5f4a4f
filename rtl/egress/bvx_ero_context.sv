// Reorder context table

module bvx_ero_context
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic [TIME_W-1:0]       now,
  input  logic [TIMEOUT_W-1:0]    timeout,
  input  arrival_update_t         arrival,
  input  logic                    release_valid,
  input  logic [CONTEXT_W-1:0]    release_context,
  input  logic [SEQ_W-1:0]        release_seq,
  input  logic                    start_valid,
  input  logic [CONTEXT_W-1:0]    start_context,
  input  logic                    handoff_valid,
  input  logic [CONTEXT_W-1:0]    handoff_context,
  input  logic                    clear_valid,
  input  logic [CONTEXT_W-1:0]    clear_context,
  input  logic [WORD_INDEX_W-1:0] clear_word,
  input  completion_t             empty_done,
  input  completion_t             probe_done,
  input  logic                    overrun_valid,
  input  logic [CONTEXT_W-1:0]    overrun_context,
  input  logic [SEQ_W-1:0]        overrun_target,
  output logic                    move_valid,
  output logic [SEQ_W-1:0]        move_count,
  output logic [NUM_CONTEXTS-1:0] synced,
  output logic [NUM_CONTEXTS-1:0] eligible,
  output logic [SEQ_W-1:0]        next_seq   [NUM_CONTEXTS],
  output logic [WINDOW_W-1:0]     head_offset[NUM_CONTEXTS],
  output word_t                   summary    [NUM_CONTEXTS]
);

  context_state_e state[NUM_CONTEXTS];
  head_t          head [NUM_CONTEXTS];
  head_t          head_now[NUM_CONTEXTS];
  head_t          empty_head;
  head_t          probe_head;
  head_t          arrival_base;
  head_t          arrival_head;
  head_t          fresh_head;
  logic [SEQ_W-1:0] target_distance;
  logic           target_ahead;
  logic           below_target;

  // Merge a search result with the cells that arrived meanwhile
  function automatic head_t merge_head(head_t tentative, logic found, logic [WINDOW_W-1:0] offset,
                                       logic [TIME_W-1:0] arrival_time, logic [TIME_W-1:0] time_now,
                                       logic [TIMEOUT_W-1:0] wait_cycles);
    head_t found_head;
    found_head.valid    = 1'b1;
    found_head.offset   = offset;
    found_head.deadline = arrival_time + TIME_W'(wait_cycles);
    found_head.expired  = (time_now - arrival_time) >= TIME_W'(wait_cycles);
    if (!found) merge_head = tentative;
    else if (tentative.valid && tentative.offset <= offset) merge_head = tentative;
    else merge_head = found_head;
  endfunction

  // Mark heads whose deadline is now
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_expiry
    always_comb begin
      head_now[c] = head[c];
      if (head[c].valid && head[c].deadline == now) head_now[c].expired = 1'b1;
    end
  end

  // Resolve search results
  assign empty_head = merge_head(head_now[empty_done.context_id], empty_done.found, empty_done.offset,
                                 empty_done.arrival_time, now, timeout);
  assign probe_head = merge_head(head_now[probe_done.context_id], probe_done.found, probe_done.offset,
                                 probe_done.arrival_time, now, timeout);

  // Place an arriving cell against the current head
  always_comb begin
    fresh_head.valid    = 1'b1;
    fresh_head.offset   = arrival.offset;
    fresh_head.deadline = now + TIME_W'(timeout);
    fresh_head.expired  = (timeout == '0);

    arrival_base = head_now[arrival.context_id];
    if (handoff_valid && handoff_context == arrival.context_id) arrival_base.valid = 1'b0;
    if (empty_done.valid && empty_done.context_id == arrival.context_id) arrival_base = empty_head;
    if (probe_done.valid && probe_done.context_id == arrival.context_id) arrival_base = probe_head;

    if (arrival.rebase || !arrival_base.valid || arrival.offset < arrival_base.offset) begin
      arrival_head = fresh_head;
    end else begin
      arrival_head = arrival_base;
    end
  end

  // Release below an overrun target, then move the release point up to it
  always_comb begin
    target_distance = overrun_target - next_seq[overrun_context];
    target_ahead    = overrun_valid && target_distance != '0 && !target_distance[SEQ_W-1];
    below_target    = head[overrun_context].valid && SEQ_W'(head[overrun_context].offset) < target_distance;
    move_valid      = target_ahead && !below_target && state[overrun_context] == CONTEXT_IDLE
                      && !(start_valid && start_context == overrun_context);
    move_count      = target_distance;
  end

  // Update each context
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_context
    logic arrival_hit;
    logic release_hit;
    logic empty_hit;
    logic probe_hit;
    logic handoff_hit;
    logic move_hit;
    logic target_hit;

    assign arrival_hit = arrival.valid && arrival.context_id == CONTEXT_W'(c);
    assign release_hit = release_valid && release_context == CONTEXT_W'(c);
    assign empty_hit   = empty_done.valid && empty_done.context_id == CONTEXT_W'(c);
    assign probe_hit   = probe_done.valid && probe_done.context_id == CONTEXT_W'(c);
    assign handoff_hit = handoff_valid && handoff_context == CONTEXT_W'(c);
    assign move_hit    = move_valid && overrun_context == CONTEXT_W'(c);
    assign target_hit  = target_ahead && below_target && overrun_context == CONTEXT_W'(c);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[c]       <= CONTEXT_IDLE;
        head[c]        <= '0;
        synced[c]      <= 1'b0;
        next_seq[c]    <= '0;
        summary[c]     <= '0;
      end else begin
        // Track the release point
        if (release_hit) begin
          next_seq[c] <= release_seq + 1'b1;
        end
        if (move_hit) next_seq[c] <= overrun_target;
        if (arrival_hit && arrival.rebase) begin
          next_seq[c] <= arrival.rebase_seq;
          synced[c]   <= 1'b1;
        end

        // Move between idle, burst and search
        if (start_valid && start_context == CONTEXT_W'(c)) state[c] <= CONTEXT_ACTIVE;
        if (handoff_hit) state[c] <= CONTEXT_LOOKUP;
        if (empty_hit || probe_hit) state[c] <= CONTEXT_IDLE;

        // Keep the lowest waiting cell
        if (arrival_hit) head[c] <= arrival_head;
        else if (probe_hit) head[c] <= probe_head;
        else if (empty_hit) head[c] <= empty_head;
        else if (handoff_hit) head[c].valid <= 1'b0;
        else if (move_hit) begin
          head[c]        <= head_now[c];
          head[c].offset <= head_now[c].offset - target_distance[WINDOW_W-1:0];
        end else head[c] <= head_now[c];

        // Clear emptied words before setting new arrivals
        if (clear_valid && clear_context == CONTEXT_W'(c)) summary[c][clear_word] <= 1'b0;
        if (arrival_hit) summary[c][arrival.word] <= 1'b1;
      end
    end

    assign head_offset[c] = head[c].offset;
    assign eligible[c] = (state[c] == CONTEXT_IDLE) && head[c].valid
                         && (head[c].offset == '0 || head[c].expired || target_hit);
  end

endmodule

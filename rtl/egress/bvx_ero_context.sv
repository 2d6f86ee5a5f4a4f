// Reorder context table

module bvx_ero_context
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic            [      TIME_W-1:0] now,
    input  logic            [      TIME_W-1:0] now_next,
    input  logic                               time_advance,
    input  logic            [      TIME_W-1:0] now_ahead      [3],
    input  logic            [   TIMEOUT_W-1:0] timeout,
    // The offset of the chosen outcome is taken per case
    // verilator lint_off UNUSEDSIGNAL
    input  arrival_update_t                    arrival,
    // verilator lint_on UNUSEDSIGNAL
    input  arrival_update_t                    arrival_case   [3],
    input  logic            [             2:0] arrival_choice,
    input  logic                               seen_valid,
    input  logic            [   CONTEXT_W-1:0] seen_context,
    input  logic                               point_valid,
    input  logic                               release_valid,
    input  logic            [   CONTEXT_W-1:0] release_context,
    input  logic            [       SEQ_W-1:0] release_seq,
    input  logic                               start_valid,
    input  logic            [   CONTEXT_W-1:0] start_context,
    input  logic                               handoff_valid,
    input  logic            [   CONTEXT_W-1:0] handoff_context,
    input  logic            [    WINDOW_W-1:0] handoff_floor,
    input  logic                               clear_valid,
    input  logic            [   CONTEXT_W-1:0] clear_context,
    input  logic            [WORD_INDEX_W-1:0] clear_word,
    input  completion_t                        empty_done,
    input  completion_t                        probe_done,
    input  logic                               overrun_valid,
    input  logic            [NUM_CONTEXTS-1:0] flushing,
    input  logic                               unsync,
    input  logic            [   ADAPTER_W-1:0] unsync_adapter,
    input  logic            [   CONTEXT_W-1:0] overrun_context,
    input  logic            [       SEQ_W-1:0] overrun_target,
    output logic                               head_changed,
    output logic                               move_valid,
    output logic            [   CONTEXT_W-1:0] move_context,
    output logic            [       SEQ_W-1:0] move_count,
    output logic            [NUM_CONTEXTS-1:0] idle,
    output logic            [NUM_CONTEXTS-1:0] searching,
    output logic            [    WINDOW_W-1:0] floor          [NUM_CONTEXTS],
    output logic            [NUM_CONTEXTS-1:0] head_valid,
    output logic            [NUM_CONTEXTS-1:0] synced,
    output logic            [NUM_CONTEXTS-1:0] eligible,
    output logic            [NUM_CONTEXTS-1:0] expiring,
    output logic            [NUM_CONTEXTS-1:0] expiring_soon,
    output logic            [NUM_CONTEXTS-1:0] expiring_later,
    output logic            [NUM_CONTEXTS-1:0] becoming,
    output logic            [NUM_CONTEXTS-1:0] forced,
    output logic            [       SEQ_W-1:0] next_seq       [NUM_CONTEXTS],
    output logic            [    WINDOW_W-1:0] head_offset    [NUM_CONTEXTS],
    output logic            [NUM_CONTEXTS-1:0] head_bank,
    output word_t                              summary        [NUM_CONTEXTS]
);

  context_state_e [NUM_CONTEXTS-1:0]                state_q;
  head_t          [NUM_CONTEXTS-1:0]                head_q;
  head_t          [NUM_CONTEXTS-1:0]                head_now;
  logic           [NUM_CONTEXTS-1:0][    SEQ_W-1:0] next_q;
  logic           [NUM_CONTEXTS-1:0][WORD_BITS-1:0] summary_q;
  logic           [NUM_CONTEXTS-1:0]                target_hit;
  logic           [NUM_CONTEXTS-1:0]                target_hit_q;
  logic           [NUM_CONTEXTS-1:0][           3:0] deadline_hit;
  logic           [NUM_CONTEXTS-1:0]                due_next;
  logic           [NUM_CONTEXTS-1:0]                due_after;
  logic           [NUM_CONTEXTS-1:0]                due_later;
  head_t                                            empty_head;
  head_t                                            probe_head;
  head_t                                            arrival_base;
  logic                                             held_move;
  logic           [NUM_ADAPTERS-1:0][   IDLE_W-1:0] idle_count;
  logic           [NUM_ADAPTERS-1:0]                quiet;

  // Lowest offset that can still hold a cell found before a search, and the slides since
  logic           [NUM_CONTEXTS-1:0][ WINDOW_W-1:0] floor_q;
  logic           [NUM_CONTEXTS-1:0][ WINDOW_W-1:0] slid_q;
  logic           [    WINDOW_W-1:0]                slide_floor;
  logic           [    WINDOW_W-1:0]                slide_slid;

  // A burst that ends in the cycle of a slide starts its search record from the slide
  always_comb begin
    slide_floor = floor_q[arrival.context_id];
    slide_slid  = slid_q[arrival.context_id];
    if (handoff_valid && handoff_context == arrival.context_id) begin
      slide_floor = handoff_floor;
      slide_slid  = '0;
    end
  end
  head_t             arrival_head;
  head_t             case_head      [3];
  head_t             case_base      [3];
  logic  [      2:0] case_changed;
  logic  [WINDOW_W-1:0] case_floor  [3];
  logic  [WINDOW_W-1:0] case_slid   [3];
  logic  [WINDOW_W-1:0] arrival_floor;
  logic  [WINDOW_W-1:0] arrival_slid;
  logic  [SEQ_W-1:0] target_distance;
  logic              target_ahead;
  logic              below_target;

  // Merge a search result with the cells that arrived meanwhile
  function automatic head_t merge_head(
      head_t tentative, logic found, logic [WINDOW_W-1:0] offset, logic [TIME_W-1:0] arrival_time,
      logic bank, logic [TIME_W-1:0] time_now, logic [TIMEOUT_W-1:0] wait_cycles);
    head_t found_head;
    found_head.valid    = 1'b1;
    found_head.bank     = bank;
    found_head.offset   = offset;
    found_head.deadline = arrival_time + TIME_W'(wait_cycles);
    found_head.expired  = (time_now - arrival_time) >= TIME_W'(wait_cycles);
    if (!found) merge_head = tentative;
    else if (tentative.valid && tentative.offset <= offset) merge_head = tentative;
    else merge_head = found_head;
  endfunction

  // Mark heads whose deadline the clock reaches in the next cycle, so that a head may leave in the
  // very cycle its timeout expires. Every deadline is compared with the next four clock values,
  // and the stop of the timers, which is known late, only chooses among the results.
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_expiry
    assign deadline_hit[c][0] = head_q[c].deadline == now;
    for (genvar ahead = 1; ahead < 4; ahead++) begin : g_ahead
      assign deadline_hit[c][ahead] = head_q[c].deadline == now_ahead[ahead-1];
    end

    assign due_next[c]  = time_advance ? deadline_hit[c][1] : deadline_hit[c][0];
    assign due_after[c] = time_advance ? deadline_hit[c][2] : deadline_hit[c][1];
    assign due_later[c] = time_advance ? deadline_hit[c][3] : deadline_hit[c][2];

    always_comb begin
      head_now[c] = head_q[c];
      if (head_q[c].valid && due_next[c]) head_now[c].expired = 1'b1;
    end
  end

  // Resolve search results
  assign empty_head = merge_head(
      head_now[empty_done.context_id],
      empty_done.found,
      empty_done.offset,
      empty_done.arrival_time,
      empty_done.bank,
      now_next,
      timeout
  );
  assign probe_head = merge_head(
      head_now[probe_done.context_id],
      probe_done.found,
      probe_done.offset - slid_q[probe_done.context_id],
      probe_done.arrival_time,
      probe_done.bank,
      now_next,
      timeout
  );

  // Place an arriving cell against the current head, once for each outcome of the release of its
  // cycle, which the arrival stage chooses late. The choice is one-hot and only picks the results.
  always_comb begin
    arrival_base = head_now[arrival.context_id];
    if (handoff_valid && handoff_context == arrival.context_id) arrival_base.valid = 1'b0;
    if (empty_done.valid && empty_done.context_id == arrival.context_id) arrival_base = empty_head;
    if (probe_done.valid && probe_done.context_id == arrival.context_id) arrival_base = probe_head;

    arrival_head  = '0;
    arrival_floor = '0;
    arrival_slid  = '0;
    for (int c = 0; c < 3; c++) begin
      head_t fresh_head;
      fresh_head.valid    = 1'b1;
      fresh_head.offset   = arrival_case[c].offset;
      fresh_head.deadline = now + TIME_W'(timeout);
      fresh_head.expired  = (now_next - now) >= TIME_W'(timeout);
      fresh_head.bank     = arrival.bank;

      case_base[c] = arrival_base;
      if (arrival_case[c].slide)
        case_base[c].offset = arrival_base.offset - arrival_case[c].slide_distance[WINDOW_W-1:0];
      if (arrival_case[c].rebase || !case_base[c].valid
          || arrival_case[c].offset < case_base[c].offset) begin
        case_head[c] = fresh_head;
      end else begin
        case_head[c] = case_base[c];
      end
      case_changed[c] = arrival_case[c].valid
                        && (arrival_case[c].rebase || arrival_case[c].slide || !case_base[c].valid
                            || arrival_case[c].offset < case_base[c].offset);
      case_floor[c] = slide_floor - arrival_case[c].slide_distance[WINDOW_W-1:0];
      case_slid[c] = slide_slid + arrival_case[c].slide_distance[WINDOW_W-1:0];

      arrival_head  = arrival_head | (case_head[c] & {$bits(head_t){arrival_choice[c]}});
      arrival_floor = arrival_floor | (case_floor[c] & {WINDOW_W{arrival_choice[c]}});
      arrival_slid  = arrival_slid | (case_slid[c] & {WINDOW_W{arrival_choice[c]}});
    end
  end

  // Announce the contexts whose head becomes eligible in the next cycle through an arrival or a
  // search result, so the release picker can offer them a cycle early
  always_comb begin
    becoming = '0;
    if (empty_done.valid && empty_head.valid && (empty_head.offset == '0 || empty_head.expired))
      becoming[empty_done.context_id] = 1'b1;
    if (probe_done.valid && probe_head.valid && (probe_head.offset == '0 || probe_head.expired))
      becoming[probe_done.context_id] = 1'b1;
    if (point_valid) becoming[seen_context] = 1'b1;
  end

  // Tell the release engine when an arrival moves the head or the release point
  assign head_changed = (case_changed & arrival_choice) != '0;

  // Release below an overrun target, then move the release point up to it
  always_comb begin
    target_distance = overrun_target - next_q[overrun_context];
    target_ahead = overrun_valid && target_distance != '0 && !target_distance[SEQ_W-1];
    below_target    = head_q[overrun_context].valid && SEQ_W'(head_q[overrun_context].offset) < target_distance;
    held_move    = target_ahead && !below_target && state_q[overrun_context] == CONTEXT_IDLE
                   && !(start_valid && start_context == overrun_context);
    move_valid = held_move || (arrival.valid && arrival.slide);
    move_context = held_move ? overrun_context : arrival.context_id;
    move_count = held_move ? target_distance : arrival.slide_distance;
  end

  // Mark the overrun context while its head lies below the target
  always_comb begin
    target_hit = '0;
    target_hit[overrun_context] = target_ahead && below_target;
  end

  // Let the overrun target free a head a cycle later, to keep the window position arithmetic off
  // the release path. A stale mark cannot free a head early, because the context leaves idle in
  // the cycle the release point reaches the target and its mark is recomputed before it returns.
  always_ff @(posedge clk) begin
    if (!rst_n) target_hit_q <= '0;
    else target_hit_q <= target_hit;
  end

  // Count the cycles in which a multicast context neither receives nor holds a cell
  for (genvar source = 0; source < NUM_ADAPTERS; source++) begin : g_idle
    localparam int unsigned C = NUM_ADAPTERS + source;

    assign quiet[source] = state_q[C] == CONTEXT_IDLE && !head_q[C].valid
                           && !(seen_valid && seen_context == CONTEXT_W'(C));

    always_ff @(posedge clk) begin
      if (!rst_n) idle_count[source] <= '0;
      else if (!quiet[source]) idle_count[source] <= '0;
      else if (idle_count[source] != IDLE_W'(IDLE_REBASE))
        idle_count[source] <= idle_count[source] + 1'b1;
    end
  end

  // Apply this cycle's updates, lowest priority first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '0;
      for (int c = 0; c < NUM_CONTEXTS; c++) head_q[c] <= '0;
      synced    <= '0;
      next_q    <= '0;
      summary_q <= '0;
      floor_q   <= '0;
      slid_q    <= '0;
    end else begin
      head_q <= head_now;

      // Rebase a multicast context on its next cell once it has been quiet long enough that
      // its sequence numbers may have moved by half their range
      for (int source = 0; source < NUM_ADAPTERS; source++) begin
        if (quiet[source] && idle_count[source] == IDLE_W'(IDLE_REBASE - 1)) begin
          synced[NUM_ADAPTERS+source] <= 1'b0;
        end
      end

      // Track the release point
      if (release_valid) next_q[release_context] <= release_seq + 1'b1;
      if (arrival.valid && arrival.slide) next_q[arrival.context_id] <= arrival.slide_target;
      if (held_move) begin
        next_q[overrun_context] <= overrun_target;
        head_q[overrun_context].offset <= head_now[overrun_context].offset
                                          - target_distance[WINDOW_W-1:0];
      end
      if (arrival.valid && arrival.rebase) begin
        next_q[arrival.context_id] <= arrival.rebase_seq;
        synced[arrival.context_id] <= 1'b1;
      end

      // Both contexts of a restarted peer rebase on its next cell
      if (unsync) begin
        synced[{1'b0, unsync_adapter}] <= 1'b0;
        synced[{1'b1, unsync_adapter}] <= 1'b0;
      end

      // Move between idle, burst and search
      if (start_valid) state_q[start_context] <= CONTEXT_ACTIVE;
      if (handoff_valid) state_q[handoff_context] <= CONTEXT_LOOKUP;
      if (empty_done.valid) state_q[empty_done.context_id] <= CONTEXT_IDLE;
      if (probe_done.valid) state_q[probe_done.context_id] <= CONTEXT_IDLE;

      // Keep the lowest waiting cell
      if (handoff_valid) head_q[handoff_context].valid <= 1'b0;
      if (empty_done.valid) head_q[empty_done.context_id] <= empty_head;
      if (probe_done.valid) head_q[probe_done.context_id] <= probe_head;
      if (arrival.valid) head_q[arrival.context_id] <= arrival_head;

      // Track what a search has already ruled out
      if (handoff_valid) begin
        floor_q[handoff_context] <= handoff_floor;
        slid_q[handoff_context]  <= '0;
      end
      if (arrival.valid && arrival.slide) begin
        floor_q[arrival.context_id] <= arrival_floor;
        slid_q[arrival.context_id]  <= arrival_slid;
      end

      // Clear emptied words before setting new arrivals
      if (clear_valid)
        summary_q[clear_context][{{(BIT_W-WORD_INDEX_W) {1'b0}}, clear_word}] <= 1'b0;
      if (arrival.valid)
        summary_q[arrival.context_id][{{(BIT_W-WORD_INDEX_W) {1'b0}}, arrival.word}] <= 1'b1;
    end
  end

  // Present each context
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_present
    assign next_seq[c] = next_q[c];
    assign head_offset[c] = head_q[c].offset;
    assign head_bank[c] = head_q[c].bank;
    assign summary[c] = summary_q[c];
    assign idle[c] = state_q[c] == CONTEXT_IDLE;
    assign expiring[c] = (state_q[c] == CONTEXT_IDLE) && head_q[c].valid && !head_q[c].expired
                         && head_now[c].expired;
    assign expiring_soon[c] = (state_q[c] == CONTEXT_IDLE) && head_q[c].valid && !head_now[c].expired
                              && due_after[c];
    assign expiring_later[c] = (state_q[c] == CONTEXT_IDLE) && head_q[c].valid && !head_now[c].expired
                               && due_later[c];
    assign head_valid[c] = head_q[c].valid;
    assign searching[c] = state_q[c] == CONTEXT_LOOKUP;
    assign forced[c] = target_hit[c];
    assign floor[c] = floor_q[c];
    assign eligible[c]    = (state_q[c] == CONTEXT_IDLE) && head_q[c].valid
                            && (head_q[c].offset == '0 || head_q[c].expired || target_hit_q[c]
                                || flushing[c]);
  end

endmodule

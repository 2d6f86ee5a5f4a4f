// Reorder release engine

module bvx_ero_release
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    // Context state
    input logic [NUM_CONTEXTS-1:0] eligible,
    input logic [NUM_CONTEXTS-1:0] expiring,
    input logic [NUM_CONTEXTS-1:0] expiring_soon,
    input logic [NUM_CONTEXTS-1:0] expiring_later,
    input logic [NUM_CONTEXTS-1:0] becoming,
    input logic [       SEQ_W-1:0] next_seq      [NUM_CONTEXTS],
    input logic [    WINDOW_W-1:0] head_offset   [NUM_CONTEXTS],
    input logic [NUM_CONTEXTS-1:0] head_bank,

    // Arrived-bank write this cycle
    input logic                              arrived_write,
    input logic          [BITMAP_ADDR_W-1:0] arrived_write_address,
    input arrival_word_t                     arrived_write_data,

    // Bitmap copies read by the engine
    output logic                              bitmap_read,
    output logic          [BITMAP_ADDR_W-1:0] bitmap_read_address,
    input  arrival_word_t                     arrived_data,
    input  word_t                             released_data,

    // Head reads on the copy of the head search while the search leaves it free
    input  logic                              search_read,
    output logic                              head_read,
    output logic          [BITMAP_ADDR_W-1:0] head_read_address,
    input  arrival_word_t                     head_arrived_data,
    input  word_t                             head_released_data,

    // Released-bank write
    output logic                      released_write,
    output logic  [BITMAP_ADDR_W-1:0] released_write_address,
    output word_t                     released_write_data,

    // Downstream room
    input logic [WINDOW_HALVES-1:0] release_room,
    input logic handoff_space,

    // Release decided this cycle
    output logic                 release_valid,
    output logic [CONTEXT_W-1:0] release_context,
    output logic [    SEQ_W-1:0] release_seq,
    output logic [ WINDOW_W-1:0] release_skip,
    output logic                 release_bank,

    // Context moves
    output logic                 start_valid,
    output logic [CONTEXT_W-1:0] start_context,
    output logic                 handoff_valid,
    output logic                 burst_valid,
    output logic [CONTEXT_W-1:0] burst_context,
    output logic [    SEQ_W-1:0] burst_position,

    // Release choices for the arrival stage, which classifies a cell for each of them
    output logic                   continue_valid,
    output logic [      SEQ_W-1:0] start_seq,
    output logic                   pending_valid,
    output logic [  CONTEXT_W-1:0] pending_context,
    output logic [   WINDOW_W-1:0] pending_index,
    output logic                   clear_known,
    output logic                   clear_wide,
    output logic [2*WORD_BITS-1:0] clear_bits,

    // Context updates that make a chosen start stale
    input logic                 arrival_valid,
    input logic [CONTEXT_W-1:0] arrival_context,
    input logic                 move_valid,
    input logic [CONTEXT_W-1:0] move_context,

    // Window slide of the active context by an arrival
    input  logic                        slide_valid,
    input  logic     [   CONTEXT_W-1:0] slide_context,
    input  logic     [       SEQ_W-1:0] slide_target,
    output handoff_t                    handoff,
    output logic                        clear_valid,
    output logic     [   CONTEXT_W-1:0] clear_context,
    output logic     [WORD_INDEX_W-1:0] clear_word
);

  localparam int unsigned GROUPS = NUM_CONTEXTS / 16;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // Word sources of the views
  localparam int unsigned SOURCES = 6;
  localparam int unsigned SOURCE_ENGINE = 0;
  localparam int unsigned SOURCE_SEARCH = 1;
  localparam int unsigned SOURCE_LAST = 2;
  localparam int unsigned SOURCE_OLDER = 3;
  localparam int unsigned SOURCE_CURRENT = 4;
  localparam int unsigned SOURCE_FOLLOWING = 5;

  // Burst state
  logic                              active;
  logic          [    CONTEXT_W-1:0] active_context;
  logic          [        SEQ_W-1:0] position;
  logic                              current_ok;
  logic          [ WORD_INDEX_W-1:0] current_word;
  arrival_word_t                     current_arrived;
  word_t                             current_released;
  logic                              following_ok;
  logic          [ WORD_INDEX_W-1:0] following_word;
  arrival_word_t                     following_arrived;
  word_t                             following_released;

  // Reads issued in the previous cycle, still in the pin flops
  logic                              sent_valid;
  logic                              sent_head;
  logic          [    CONTEXT_W-1:0] sent_context;
  logic          [ WORD_INDEX_W-1:0] sent_word;
  logic                              sent_pair;
  logic                              head_sent;
  logic          [    CONTEXT_W-1:0] head_sent_context;
  logic          [ WORD_INDEX_W-1:0] head_sent_word;
  logic                              take_head;
  logic                              take_pair;

  // Word after the head, read with it, whose data arrives now
  logic                              pair_valid;
  logic          [    CONTEXT_W-1:0] pair_context;
  logic          [ WORD_INDEX_W-1:0] pair_word;
  logic                              load_pair;

  // Whether the read and the word after the head belong to the burst context, compared a cycle
  // ahead for both outcomes of the start so that the views select from flops alone
  logic                              read_active;
  logic                              pair_active;

  // Read issued two cycles ago, whose data arrives now
  logic                              read_valid;
  logic                              read_following;
  logic          [    CONTEXT_W-1:0] read_context;
  logic          [ WORD_INDEX_W-1:0] read_word;
  logic                              read_toggle;
  logic                              read_search;
  logic          [        BIT_W-1:0] read_bit;

  // Bitmap writes of the last two cycles, which that read could not see
  logic                              arrived_last_valid;
  logic          [BITMAP_ADDR_W-1:0] arrived_last_address;
  arrival_word_t                     arrived_last_data;
  logic                              released_last_valid;
  logic          [BITMAP_ADDR_W-1:0] released_last_address;
  word_t                             released_last_data;
  logic                              arrived_older_valid;
  logic          [BITMAP_ADDR_W-1:0] arrived_older_address;
  arrival_word_t                     arrived_older_data;
  logic                              released_older_valid;
  logic          [BITMAP_ADDR_W-1:0] released_older_address;
  word_t                             released_older_data;

  // Word reads of this cycle
  logic          [ WORD_INDEX_W-1:0] following_target;
  logic          [ WORD_INDEX_W-1:0] pick_next_word;
  logic          [ WORD_INDEX_W-1:0] staged_next_word;
  logic                              loading_head;
  logic          [ WORD_INDEX_W-1:0] known_word;
  logic                              follow_need;
  logic                              follow_urgent;
  logic                              follow_read;
  logic                              staged_follow;
  logic                              pair_read;
  logic                              head_want;
  logic                              prefetch;

  // Picker
  logic          [       GROUPS-1:0] group_valid;
  logic          [              3:0] group_index             [GROUPS];
  logic          [             15:0] group_mask              [GROUPS];
  logic          [       GROUPS-1:0] second_valid;
  logic          [              3:0] second_index            [GROUPS];
  logic          [       GROUPS-1:0] keep_offer;
  logic          [       GROUPS-1:0] keep_first;
  logic          [              3:0] keep_index              [GROUPS];
  logic          [        SEQ_W-1:0] keep_seq                [GROUPS];
  logic          [       GROUPS-1:0] after_offer;
  logic          [       GROUPS-1:0] after_first;
  logic          [              3:0] after_index             [GROUPS];
  logic          [        SEQ_W-1:0] after_seq               [GROUPS];
  logic          [       GROUPS-1:0] top_mask;
  logic                              pick_ready;
  logic                              missed;
  logic          [      GROUP_W-1:0] missed_group;
  logic                              keep_valid;
  logic          [      GROUP_W-1:0] keep_group;
  logic                              after_valid;
  logic          [      GROUP_W-1:0] after_group;
  logic                              choice_valid;
  logic          [      GROUP_W-1:0] choice_group;
  logic          [    CONTEXT_W-1:0] choice_context;
  logic          [        SEQ_W-1:0] choice_seq;
  logic                              choice_first;
  logic          [ WORD_INDEX_W-1:0] choice_next_word;

  // Start chosen in the previous cycle
  logic                              pick_valid;
  logic                              pick_fresh;
  logic          [      GROUP_W-1:0] pick_group;
  logic          [    CONTEXT_W-1:0] pick_context;
  logic          [        SEQ_W-1:0] pick_seq;
  logic                              touched_valid;
  logic          [    CONTEXT_W-1:0] touched_context;
  logic                              moved_valid;
  logic          [    CONTEXT_W-1:0] moved_context;
  logic                              pick_first;

  // Start staged behind the pick, with its head word on the way
  logic                              staged_valid;
  logic                              staged_fresh;
  logic                              staged_fetched;
  logic                              staged_paired;
  logic          [      GROUP_W-1:0] staged_group;
  logic          [    CONTEXT_W-1:0] staged_context;
  logic          [        SEQ_W-1:0] staged_seq;
  logic          [     WINDOW_W-1:0] staged_skip;
  logic                              staged_bank;
  logic                              staged_first;
  logic                              staged_ready;

  // Views of this cycle
  logic                              load_current;
  logic                              load_following;
  logic          [      SOURCES-1:0] read_arrived_source;
  logic          [      SOURCES-1:0] read_released_source;
  logic          [      SOURCES-1:0] pair_arrived_source;
  logic          [      SOURCES-1:0] pair_released_source;
  logic          [      SOURCES-1:0] current_arrived_source;
  logic          [      SOURCES-1:0] current_released_source;
  logic          [      SOURCES-1:0] following_arrived_source;
  logic          [      SOURCES-1:0] following_released_source;
  logic          [      SOURCES-1:0] position_arrived_source;
  logic          [      SOURCES-1:0] position_released_source;
  word_t                             current_toggle;
  word_t                             position_toggle;
  word_t                             position_mask;
  logic                              occupied_here;
  logic                              view_current_ok;
  logic          [ WORD_INDEX_W-1:0] view_current_word;
  arrival_word_t                     view_current_arrived;
  word_t                             view_current_released;
  logic                              view_following_ok;
  logic          [ WORD_INDEX_W-1:0] view_following_word;
  arrival_word_t                     view_following_arrived;
  word_t                             view_following_released;
  logic          [ WORD_INDEX_W-1:0] position_word;
  logic          [        BIT_W-1:0] position_bit;
  logic                              in_current;
  logic                              in_following;
  logic                              known;
  arrival_word_t                     word_arrived;
  word_t                             word_released;
  word_t                             occupancy;
  word_t                             following_occupancy;
  word_t                             above;
  word_t                             below;
  logic                              following_adjacent;
  logic                              continue_space;
  logic                              start_space;
  logic                              continue_burst;
  logic                              head_apart;
  logic                              burst_write;
  logic                              deferred_write;
  word_t                             burst_released;
  logic                              gap;
  logic                              start;
  logic                              started;
  logic                              started_first;
  logic          [    CONTEXT_W-1:0] started_context;
  word_t                             written_released;
  word_t                             written_occupancy;

  // Next state
  logic                              next_current_ok;
  logic          [ WORD_INDEX_W-1:0] next_current_word;
  arrival_word_t                     next_current_arrived;
  word_t                             next_current_released;
  logic                              next_following_ok;
  logic          [ WORD_INDEX_W-1:0] next_following_word;
  arrival_word_t                     next_following_arrived;
  word_t                             next_following_released;
  logic          [    CONTEXT_W-1:0] next_context;
  logic                              next_active;

  // Remember the last start for the group pointers, which keeps the start off the path into the
  // group registers
  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else started <= start;
  end

  always_ff @(posedge clk) begin
    started_context <= start_context;
    started_first   <= staged_first;
  end

  // Offer two eligible contexts per group, registered. The staged context is left out of the
  // request, because it starts in this cycle or is dropped, so that after a start the group
  // offers two contexts that are not yet on their way. The group pointer moves only past a start
  // of its first offer, because the pick and the stage advance in every cycle and a start of the
  // second offer would otherwise skip the first. It also moves past a first offer that is neither
  // eligible nor due within two cycles. While the timers stop, a head offered ahead of its
  // timeout stays so, and keeping the turn on it would hold back a head below an overrun target,
  // whose release lets the timers run again.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [     15:0] staged_bit;
    logic [     15:0] request;
    logic [      4:0] first;
    logic [      4:0] second;
    logic             first_ready;
    logic             second_ready;
    logic             first_picked;
    logic             second_picked;
    logic             first_staged;
    logic             second_staged;
    logic             keep_second;
    logic             after_second;
    logic [SEQ_W-1:0] first_seq;
    logic [SEQ_W-1:0] second_seq;

    always_comb begin
      staged_bit = '0;
      if (staged_valid && staged_group == GROUP_W'(g)) staged_bit[staged_context[3:0]] = 1'b1;
      request = (eligible[16*g+:16] | expiring[16*g+:16] | expiring_soon[16*g+:16]
                 | expiring_later[16*g+:16] | becoming[16*g+:16]) & ~staged_bit;
      first = round_robin(request, group_mask[g]);
      second = round_robin_second(request, group_mask[g]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_valid[g]  <= 1'b0;
        group_index[g]  <= '0;
        second_valid[g] <= 1'b0;
        second_index[g] <= '0;
        group_mask[g]   <= '1;
      end else begin
        group_valid[g]  <= first[4];
        group_index[g]  <= first[3:0];
        second_valid[g] <= second[4];
        second_index[g] <= second[3:0];
        if (started && started_first && started_context[CONTEXT_W-1:4] == GROUP_W'(g)) begin
          group_mask[g] <= ~((16'd2 << started_context[3:0]) - 1'b1);
        end else if (group_valid[g] && !first_ready) begin
          group_mask[g] <= ~((16'd2 << group_index[g]) - 1'b1);
        end
      end
    end

    // A head that expires within two cycles is chosen now, so that it can start in the cycle
    // of its timeout
    assign first_ready   = group_valid[g] && (eligible[{GROUP_W'(g), group_index[g]}]
                                              || expiring[{GROUP_W'(g), group_index[g]}]
                                              || expiring_soon[{GROUP_W'(g), group_index[g]}]);
    assign second_ready  = second_valid[g] && (eligible[{GROUP_W'(g), second_index[g]}]
                                               || expiring[{GROUP_W'(g), second_index[g]}]
                                               || expiring_soon[{GROUP_W'(g), second_index[g]}]);
    assign first_picked  = pick_valid && pick_group == GROUP_W'(g)
                           && pick_context[3:0] == group_index[g];
    assign second_picked = pick_valid && pick_group == GROUP_W'(g)
                           && pick_context[3:0] == second_index[g];
    assign first_staged  = staged_valid && staged_group == GROUP_W'(g)
                           && staged_context[3:0] == group_index[g];
    assign second_staged = staged_valid && staged_group == GROUP_W'(g)
                           && staged_context[3:0] == second_index[g];

    // Offer the first context unless it is the pick of this cycle or cannot be chosen, else the
    // second, and on a start neither may be the staged context
    assign keep_first[g] = first_ready && !first_picked;
    assign keep_second = second_ready && !second_picked;
    assign keep_offer[g] = keep_first[g] || keep_second;
    assign keep_index[g] = keep_first[g] ? group_index[g] : second_index[g];
    assign after_first[g] = keep_first[g] && !first_staged;
    assign after_second = keep_second && !second_staged;
    assign after_offer[g] = after_first[g] || after_second;
    assign after_index[g] = after_first[g] ? group_index[g] : second_index[g];

    // First numbers of both offers, from flops early in the cycle
    assign first_seq = next_seq[{GROUP_W'(g), group_index[g]}]
                       + SEQ_W'(head_offset[{GROUP_W'(g), group_index[g]}]);
    assign second_seq = next_seq[{GROUP_W'(g), second_index[g]}]
                        + SEQ_W'(head_offset[{GROUP_W'(g), second_index[g]}]);
    assign keep_seq[g] = keep_first[g] ? first_seq : second_seq;
    assign after_seq[g] = after_first[g] ? first_seq : second_seq;
  end

  // Take the pick again when no group offers another context, so that a lone eligible context
  // is staged in every cycle. On a start it must not be the staged context. Its numbers are
  // carried over, so it must be eligible now, when they are known to be its current ones.
  assign pick_ready = pick_valid && pick_fresh && eligible[pick_context];

  // Choose the next start two cycles ahead, once as if this cycle starts nothing and once as if
  // it starts the staged context, which must then not be chosen again. Only the last mux waits
  // for the late start decision.
  always_comb begin
    // Fewer than 16 groups leave the top index bit unused
    // verilator lint_off UNUSEDSIGNAL
    logic [          4:0] keep_choice;
    logic [          4:0] after_choice;
    // verilator lint_on UNUSEDSIGNAL
    logic [         15:0] keep_request;
    logic [         15:0] after_request;
    logic [         15:0] keep_mask;
    logic [         15:0] after_mask;
    logic                 keep_again;
    logic                 after_again;
    logic [CONTEXT_W-1:0] keep_context;
    logic [CONTEXT_W-1:0] after_context;
    logic [    SEQ_W-1:0] keep_choice_seq;
    logic [    SEQ_W-1:0] after_choice_seq;
    keep_request = '0;
    after_request = '0;
    keep_mask = '0;
    after_mask = '0;
    keep_request[GROUPS-1:0] = keep_offer;
    after_request[GROUPS-1:0] = after_offer;
    keep_mask[GROUPS-1:0] = top_mask;
    after_mask[GROUPS-1:0] = ~((GROUPS'(2) << staged_group) - 1'b1);
    keep_choice = round_robin(keep_request, keep_mask);
    after_choice = round_robin(after_request, after_mask);
    keep_group = keep_choice[GROUP_W-1:0];
    after_group = after_choice[GROUP_W-1:0];
    keep_valid = keep_choice[4];
    after_valid = after_choice[4];
    keep_again = !keep_valid && pick_ready;
    after_again = !after_valid && pick_ready && !(staged_valid && staged_context == pick_context);
    keep_context = keep_again ? pick_context : {keep_group, keep_index[keep_group]};
    after_context = after_again ? pick_context : {after_group, after_index[after_group]};
    keep_choice_seq = keep_again ? pick_seq : keep_seq[keep_group];
    after_choice_seq = after_again ? pick_seq : after_seq[after_group];

    choice_valid = start ? after_valid || after_again : keep_valid || keep_again;
    choice_context = start ? after_context : keep_context;
    choice_group = choice_context[CONTEXT_W-1:4];
    choice_seq = start ? after_choice_seq : keep_choice_seq;
    choice_first              = start ? (after_again ? pick_first : after_first[after_group])
                                      : (keep_again ? pick_first : keep_first[keep_group]);
    choice_next_word          = start ? after_choice_seq[WINDOW_W-1:BIT_W] + 1'b1
                                      : keep_choice_seq[WINDOW_W-1:BIT_W] + 1'b1;
  end

  // Register the choice with its numbers. An arrival that becomes the head of the chosen context
  // in this cycle, or a window move there, changes its numbers, so such a choice is not used.
  // Both are kept for a cycle and compared with the pick, because the choice comes late.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid    <= 1'b0;
      touched_valid <= 1'b0;
      moved_valid   <= 1'b0;
    end else begin
      pick_valid    <= choice_valid;
      touched_valid <= arrival_valid;
      moved_valid   <= move_valid;
    end
  end

  always_ff @(posedge clk) begin
    pick_group      <= choice_group;
    pick_context    <= choice_context;
    pick_seq        <= choice_seq;
    pick_first      <= choice_first;
    pick_next_word  <= choice_next_word;
    touched_context <= arrival_context;
    moved_context   <= move_context;
  end

  assign pick_fresh = !(touched_valid && touched_context == pick_context)
                      && !(moved_valid && moved_context == pick_context);

  // Stage the pick for a cycle while its head word is read. Its skip and bank are read now from
  // the pick register, and a pick that is still fresh has the same ones as at its choice.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid   <= 1'b0;
      staged_fresh   <= 1'b0;
      staged_fetched <= 1'b0;
    end else begin
      staged_valid <= pick_valid;
      staged_fresh   <= pick_fresh && !(arrival_valid && arrival_context == pick_context)
                        && !(move_valid && move_context == pick_context);
      staged_fetched <= prefetch || head_read;
      staged_paired <= pair_read;
    end
  end

  always_ff @(posedge clk) begin
    staged_group     <= pick_group;
    staged_context   <= pick_context;
    staged_seq       <= pick_seq;
    staged_skip      <= head_offset[pick_context];
    staged_bank      <= head_bank[pick_context];
    staged_first     <= pick_first;
    staged_next_word <= pick_next_word;
  end

  assign staged_ready = staged_valid && staged_fresh && staged_fetched && eligible[staged_context];

  // Keep the head word of a start, else the word after the current one. A following word read
  // in the cycle of a start belongs to the burst that ends there.
  assign take_head = start && (head_sent || (sent_valid && sent_head));
  assign take_pair = start && head_sent && sent_valid && sent_pair;

  // Pass the group of a staged start that is no longer eligible a cycle later, because a head
  // chosen ahead of its timeout stays ineligible while the timers stop
  always_ff @(posedge clk) begin
    if (!rst_n) missed <= 1'b0;
    else missed <= staged_valid && !eligible[staged_context];
  end

  always_ff @(posedge clk) missed_group <= staged_group;

  always_ff @(posedge clk) begin
    if (!rst_n) top_mask <= '1;
    else if (start) top_mask <= ~((GROUPS'(2) << staged_group) - 1'b1);
    else if (missed) top_mask <= ~((GROUPS'(2) << missed_group) - 1'b1);
  end

  // Choose the source of every word view from flops, so that read data passes a single AND-OR
  // level on its way to the release decision. A loaded word takes the newer of the writes it
  // missed, else its read data.
  function automatic logic [SOURCES-1:0] read_source(logic last_hit, logic older_hit,
                                                     logic search);
    read_source = '0;
    if (last_hit) read_source[SOURCE_LAST] = 1'b1;
    else if (older_hit) read_source[SOURCE_OLDER] = 1'b1;
    else if (search) read_source[SOURCE_SEARCH] = 1'b1;
    else read_source[SOURCE_ENGINE] = 1'b1;
  endfunction

  function automatic arrival_word_t pick_arrived(logic [SOURCES-1:0] source, arrival_word_t engine,
                                                 arrival_word_t search, arrival_word_t last,
                                                 arrival_word_t older, arrival_word_t current,
                                                 arrival_word_t following);
    localparam int unsigned W = $bits(arrival_word_t);
    pick_arrived = arrival_word_t'(((engine & {W{source[SOURCE_ENGINE]}})
                                    | (search & {W{source[SOURCE_SEARCH]}}))
                                   | ((last & {W{source[SOURCE_LAST]}})
                                      | (older & {W{source[SOURCE_OLDER]}}))
                                   | ((current & {W{source[SOURCE_CURRENT]}})
                                      | (following & {W{source[SOURCE_FOLLOWING]}})));
  endfunction

  function automatic word_t pick_released(logic [SOURCES-1:0] source, word_t engine, word_t search,
                                          word_t last, word_t older, word_t current,
                                          word_t following);
    pick_released = ((engine & {WORD_BITS{source[SOURCE_ENGINE]}})
                     | (search & {WORD_BITS{source[SOURCE_SEARCH]}}))
                    | ((last & {WORD_BITS{source[SOURCE_LAST]}})
                       | (older & {WORD_BITS{source[SOURCE_OLDER]}}))
                    | ((current & {WORD_BITS{source[SOURCE_CURRENT]}})
                       | (following & {WORD_BITS{source[SOURCE_FOLLOWING]}}));
  endfunction

  // Select the sources of the current, following and position views
  always_comb begin
    load_current = read_valid && !read_following && active && read_active;
    load_following = read_valid && read_following && active && read_active;
    load_pair = pair_valid && active && pair_active;
    read_arrived_source = read_source(
        arrived_last_valid && arrived_last_address == {read_context, read_word},
        arrived_older_valid && arrived_older_address == {read_context, read_word},
        read_search
    );
    read_released_source = read_source(
        released_last_valid && released_last_address == {read_context, read_word},
        released_older_valid && released_older_address == {read_context, read_word},
        read_search
    );
    pair_arrived_source = read_source(
        arrived_last_valid && arrived_last_address == {pair_context, pair_word},
        arrived_older_valid && arrived_older_address == {pair_context, pair_word},
        1'b0
    );
    pair_released_source = read_source(
        released_last_valid && released_last_address == {pair_context, pair_word},
        released_older_valid && released_older_address == {pair_context, pair_word},
        1'b0
    );

    view_current_ok = current_ok || load_current;
    view_current_word = load_current ? read_word : current_word;
    view_following_ok = following_ok || load_following || load_pair;
    view_following_word = load_pair ? pair_word : load_following ? read_word : following_word;
    current_arrived_source = load_current ? read_arrived_source : SOURCES'(1) << SOURCE_CURRENT;
    current_released_source = load_current ? read_released_source : SOURCES'(1) << SOURCE_CURRENT;
    following_arrived_source = load_pair ? pair_arrived_source
                               : load_following ? read_arrived_source
                               : SOURCES'(1) << SOURCE_FOLLOWING;
    following_released_source = load_pair ? pair_released_source
                                : load_following ? read_released_source
                                : SOURCES'(1) << SOURCE_FOLLOWING;
    current_toggle = (load_current && read_toggle) ? word_t'(1) << read_bit : '0;

    position_word = position[WINDOW_W-1:BIT_W];
    position_bit = position[BIT_W-1:0];
    position_mask = word_t'(1) << position_bit;
    in_current = view_current_ok && view_current_word == position_word;
    in_following = !in_current && view_following_ok && view_following_word == position_word;
    known = in_current || in_following;
    position_arrived_source = in_current ? current_arrived_source : following_arrived_source;
    position_released_source = in_current ? current_released_source : following_released_source;
    position_toggle = in_current ? current_toggle : '0;
  end

  // Build the views
  always_comb begin
    view_current_arrived = pick_arrived(
        current_arrived_source,
        arrived_data,
        head_arrived_data,
        arrived_last_data,
        arrived_older_data,
        current_arrived,
        following_arrived
    );
    view_current_released = pick_released(
        current_released_source,
        released_data,
        head_released_data,
        released_last_data,
        released_older_data,
        current_released,
        following_released
    ) ^ current_toggle;
    view_following_arrived = pick_arrived(
        following_arrived_source,
        arrived_data,
        head_arrived_data,
        arrived_last_data,
        arrived_older_data,
        current_arrived,
        following_arrived
    );
    view_following_released = pick_released(
        following_released_source,
        released_data,
        head_released_data,
        released_last_data,
        released_older_data,
        current_released,
        following_released
    );
    word_arrived = pick_arrived(
        position_arrived_source,
        arrived_data,
        head_arrived_data,
        arrived_last_data,
        arrived_older_data,
        current_arrived,
        following_arrived
    );
    word_released = pick_released(
        position_released_source,
        released_data,
        head_released_data,
        released_last_data,
        released_older_data,
        current_released,
        following_released
    ) ^ position_toggle;
    occupancy = word_arrived.arrived ^ word_released;
    following_occupancy = view_following_arrived.arrived ^ view_following_released;
  end

  // Decide the release of this cycle
  always_comb begin
    occupied_here = (occupancy & position_mask) != '0;
    continue_space = release_room[position[0]] && run;
    start_space = release_room[staged_seq[0]] && run;
    continue_burst = active && known && occupied_here && continue_space;
    gap = active && known && !occupied_here && handoff_space;
    start = (!active || gap) && staged_ready && start_space;
    start_seq = staged_seq;
  end

  // Find the next waiting cell in the loaded words
  always_comb begin
    above = occupancy & ('1 << position_bit);
    below = occupancy & ~('1 << position_bit);
    following_adjacent = in_current && view_following_ok && view_following_word == position_word + 1'b1;

    handoff.context_id = active_context;
    handoff.position = position;
    handoff.found = (above != '0) || (following_adjacent && following_occupancy != '0);
    handoff.offset = (above != '0) ? WINDOW_W'(first_set(above) - position_bit) :
        WINDOW_W'(WORD_BITS) - WINDOW_W'(position_bit) + WINDOW_W'(first_set(following_occupancy));
    handoff.found_bank = (above != '0) ? word_arrived.live[first_set(above)] :
        view_following_arrived.live[first_set(following_occupancy)];
    handoff.first_word = following_adjacent ? position_word + WORD_INDEX_W'(2) : position_word + 1'b1;
    handoff.low_bits = below;
    handoff.low_live = word_arrived.live;
  end

  assign handoff_valid  = gap;
  assign burst_valid    = active;
  assign burst_context  = active_context;
  assign burst_position = position;
  assign continue_valid = continue_burst;

  // Keep a release whose released bit is written only in the next cycle, the head of a start
  // and a cell in the word after the head
  always_ff @(posedge clk) begin
    if (!rst_n) pending_valid <= 1'b0;
    else pending_valid <= start || (continue_burst && head_apart);
  end

  always_ff @(posedge clk) begin
    pending_context <= release_context;
    pending_index   <= release_seq[WINDOW_W-1:0];
  end

  // Show the arrival stage the waiting cells of the kept words from the position word on
  assign clear_known = active && known;
  assign clear_wide = following_adjacent;
  assign clear_bits = {following_adjacent ? following_occupancy : word_t'(0), occupancy};

  // Release the head of a new context or the next cell of the burst
  always_comb begin
    release_valid   = continue_burst || start;
    release_context = start ? staged_context : active_context;
    release_seq     = start ? start_seq : position;
    release_skip    = start ? staged_skip : '0;
    release_bank    = start ? staged_bank : word_arrived.live[position_bit];
    start_valid     = start;
    start_context   = staged_context;
  end

  // Write the released bank. The released bit of a new head is written with its own word, so
  // a burst whose next cell lies in the word after the head writes that word a cycle later.
  // That cycle either continues in the same word or writes nothing else. The arrival stage
  // leaves out the cell released in its own cycle and takes the writes of later cycles, and no
  // search reads a context in a burst, so every reader sees the late write in time.
  always_comb begin
    head_apart = load_current && read_toggle && !in_current;
    burst_write = continue_burst && !head_apart;
    burst_released = word_released ^ (word_t'(1) << position_bit);
    released_write = continue_burst || (load_current && read_toggle) || deferred_write;
    released_write_address = {
      active_context, burst_write && in_following ? view_following_word : view_current_word
    };
    written_released = burst_write ? burst_released : view_current_released;
    written_occupancy      = burst_write ? occupancy & ~(word_t'(1) << position_bit)
                                         : view_current_arrived.arrived ^ view_current_released;
    released_write_data = written_released;
    clear_valid = released_write && written_occupancy == '0;
    clear_context = active_context;
    clear_word = released_write_address[WORD_INDEX_W-1:0];
  end

  // Advance the burst words
  always_comb begin
    next_active             = start || (active && !gap);
    next_context            = start ? staged_context : active_context;
    next_current_ok         = view_current_ok;
    next_current_word       = view_current_word;
    next_current_arrived    = view_current_arrived;
    next_current_released   = view_current_released;
    next_following_ok       = view_following_ok;
    next_following_word     = view_following_word;
    next_following_arrived  = view_following_arrived;
    next_following_released = view_following_released;

    if (continue_burst && in_current) next_current_released = burst_released;
    if (in_following) begin
      next_current_ok       = 1'b1;
      next_current_word     = view_following_word;
      next_current_arrived  = view_following_arrived;
      next_current_released = continue_burst ? burst_released : view_following_released;
      next_following_ok     = 1'b0;
    end
    if (start || gap) begin
      next_current_ok   = 1'b0;
      next_following_ok = 1'b0;
    end

    // Drop a following word that is not the one after the current word. A second read of the
    // word that the burst has just entered can land there, and with both words marked loaded
    // no read would follow, so a burst that reached the next word would wait for good.
    if (next_current_ok && (next_following_word != next_current_word + 1'b1)) begin
      next_following_ok = 1'b0;
    end

    // Apply this cycle's arrival to the kept words
    if (arrived_write && arrived_write_address == {next_context, next_current_word}) begin
      next_current_arrived = arrived_write_data;
    end
    if (arrived_write && arrived_write_address == {next_context, next_following_word}) begin
      next_following_arrived = arrived_write_data;
    end
  end

  // Read the head word of the pick on the search copy and the word after it on this copy, so a
  // burst can continue past the end of its first word. A burst about to run past its current
  // word takes this copy first. Every address comes from flops, because the wrapper looks up
  // the bank before its pin flops.
  always_comb begin
    loading_head = read_valid && !read_following;
    known_word = loading_head ? read_word : current_word;
    follow_need   = active && (current_ok || loading_head) && !following_ok
                    && !(sent_valid && !sent_head && sent_context == active_context)
                    && !(read_valid && read_following && read_active)
                    && !(pair_valid && pair_active);
    follow_urgent = position[WINDOW_W-1:BIT_W] != known_word
                    || position[BIT_W-1:0] >= BIT_W'(WORD_BITS - 2);
    head_want = pick_valid && pick_fresh;
    head_read = head_want && !search_read;
    head_read_address = {pick_context, pick_seq[WINDOW_W-1:BIT_W]};
    follow_read = follow_need && (follow_urgent || !head_want);
    pair_read = head_read && !follow_read;
    prefetch = head_want && !head_read && !follow_read;
    staged_follow = !follow_read && !head_want && staged_valid && staged_fresh && staged_fetched
                    && !staged_paired;
    bitmap_read = follow_read || pair_read || prefetch || staged_follow;
    if (follow_read) bitmap_read_address = {active_context, following_target};
    else if (pair_read) bitmap_read_address = {pick_context, pick_next_word};
    else if (staged_follow) bitmap_read_address = {staged_context, staged_next_word};
    else bitmap_read_address = {pick_context, pick_seq[WINDOW_W-1:BIT_W]};
  end

  // Register burst state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active               <= 1'b0;
      deferred_write       <= 1'b0;
      current_ok           <= 1'b0;
      following_ok         <= 1'b0;
      sent_valid           <= 1'b0;
      read_valid           <= 1'b0;
      arrived_last_valid   <= 1'b0;
      released_last_valid  <= 1'b0;
      arrived_older_valid  <= 1'b0;
      released_older_valid <= 1'b0;
    end else begin
      active               <= next_active;
      deferred_write       <= continue_burst && head_apart;
      current_ok           <= next_current_ok;
      following_ok         <= next_following_ok;
      sent_valid           <= bitmap_read;
      head_sent            <= head_read;
      pair_valid           <= take_pair;
      read_valid           <= take_head || (sent_valid && !sent_head && !sent_pair);
      arrived_last_valid   <= arrived_write;
      released_last_valid  <= released_write;
      arrived_older_valid  <= arrived_last_valid;
      released_older_valid <= released_last_valid;
    end
  end

  always_ff @(posedge clk) begin
    active_context <= next_context;
    if (start) position <= start_seq + 1'b1;
    else if (slide_valid && slide_context == active_context) position <= slide_target;
    else if (continue_burst) position <= position + 1'b1;
    current_word <= next_current_word;
    current_arrived <= next_current_arrived;
    current_released <= next_current_released;
    following_word <= next_following_word;
    following_arrived <= next_following_arrived;
    following_released <= next_following_released;
    following_target <= start ? start_seq[WINDOW_W-1:BIT_W] + 1'b1 : next_current_word + 1'b1;
    sent_head <= prefetch;
    sent_pair <= pair_read;
    pair_context <= sent_context;
    pair_word <= sent_word;
    sent_context <= bitmap_read_address[BITMAP_ADDR_W-1:WORD_INDEX_W];
    sent_word <= bitmap_read_address[WORD_INDEX_W-1:0];
    head_sent_context <= head_read_address[BITMAP_ADDR_W-1:WORD_INDEX_W];
    head_sent_word <= head_read_address[WORD_INDEX_W-1:0];
    read_following <= !take_head;
    read_context <= take_head && head_sent ? head_sent_context : sent_context;
    read_active <= start ? (head_sent ? head_sent_context : sent_context) == staged_context
                         : sent_context == active_context;
    pair_active <= start ? sent_context == staged_context : sent_context == active_context;
    read_word <= take_head && head_sent ? head_sent_word : sent_word;
    read_toggle <= take_head;
    read_search <= take_head && head_sent;
    read_bit <= start_seq[BIT_W-1:0];
    arrived_last_address <= arrived_write_address;
    arrived_last_data <= arrived_write_data;
    released_last_address <= released_write_address;
    released_last_data <= released_write_data;
    arrived_older_address <= arrived_last_address;
    arrived_older_data <= arrived_last_data;
    released_older_address <= released_last_address;
    released_older_data <= released_last_data;
  end

endmodule

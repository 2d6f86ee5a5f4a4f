// Reorder release order proof harness

module bvx_formal_ero_order
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic                     run,
  input logic                     timers_stopped,
  input logic [TIMEOUT_W-1:0]     timeout,
  input logic [CONTEXT_W-1:0]     watch,

  // Arrival stage
  input logic                     arrival_valid,
  input logic [CONTEXT_W-1:0]     arrival_context,
  input logic [SEQ_W-1:0]         arrival_rebase_seq,
  input logic [WINDOW_W-1:0]      arrival_offset,
  input logic [WORD_INDEX_W-1:0]  arrival_word,
  input logic                     arrival_bank,
  input logic                     arrival_slide,
  input logic [SEQ_W-1:0]         arrival_slide_distance,
  input logic                     seen_valid,
  input logic [CONTEXT_W-1:0]     seen_context,
  input logic                     point_valid,
  input logic                     overrun_valid,
  input logic [CONTEXT_W-1:0]     overrun_context,
  input logic [SEQ_W-1:0]         overrun_target,
  input logic [NUM_CONTEXTS-1:0]  flushing,
  input logic                     unsync,
  input logic [ADAPTER_W-1:0]     unsync_adapter,

  // Bitmap banks, taken as free words
  input logic                     arrived_write,
  input logic [BITMAP_ADDR_W-1:0] arrived_write_address,
  input arrival_word_t            arrived_write_data,
  input arrival_word_t            arrived_data,
  input word_t                    released_data,
  input logic                     search_read,
  input arrival_word_t            head_arrived_data,
  input word_t                    head_released_data,

  // Head search and downstream room
  input completion_t              empty_done,
  input completion_t              probe_done,
  input logic [WINDOW_W-1:0]      handoff_floor,
  input logic [WINDOW_HALVES-1:0] release_room,
  input logic                     handoff_space
);

  localparam int unsigned HALF = 2 ** (SEQ_W - 1);

  logic [TIME_W-1:0]       now;
  logic [TIME_W-1:0]       now_next;
  arrival_update_t         arrival;
  logic [SEQ_W-1:0]        arrival_base;
  logic                    head_changed;
  logic                    move_valid;
  logic [CONTEXT_W-1:0]    move_context;
  logic [SEQ_W-1:0]        move_count;
  logic [NUM_CONTEXTS-1:0] idle;
  logic [NUM_CONTEXTS-1:0] searching;
  logic [WINDOW_W-1:0]     floor          [NUM_CONTEXTS];
  logic [NUM_CONTEXTS-1:0] head_valid;
  logic [NUM_CONTEXTS-1:0] synced;
  logic [NUM_CONTEXTS-1:0] eligible;
  logic [NUM_CONTEXTS-1:0] expiring;
  logic [NUM_CONTEXTS-1:0] expiring_soon;
  logic [NUM_CONTEXTS-1:0] expiring_later;
  logic [NUM_CONTEXTS-1:0] becoming;
  logic [NUM_CONTEXTS-1:0] forced;
  logic [SEQ_W-1:0]        next_seq       [NUM_CONTEXTS];
  logic [WINDOW_W-1:0]     head_offset    [NUM_CONTEXTS];
  logic [NUM_CONTEXTS-1:0] head_bank;
  word_t                   summary        [NUM_CONTEXTS];
  logic                    release_valid;
  logic [CONTEXT_W-1:0]    release_context;
  logic [SEQ_W-1:0]        release_seq;
  logic [WINDOW_W-1:0]     release_skip;
  logic                    release_bank;
  logic                    start_valid;
  logic [CONTEXT_W-1:0]    start_context;
  logic                    handoff_valid;
  logic                    burst_valid;
  logic [CONTEXT_W-1:0]    burst_context;
  logic [SEQ_W-1:0]        burst_position;
  logic                    continue_valid;
  logic [SEQ_W-1:0]        start_seq;
  logic                    pending_valid;
  logic [CONTEXT_W-1:0]    pending_context;
  logic [WINDOW_W-1:0]     pending_index;
  logic                    clear_known;
  logic                    clear_wide;
  logic [2*WORD_BITS-1:0]  clear_bits;
  handoff_t                handoff;
  logic                    clear_valid;
  logic [CONTEXT_W-1:0]    clear_context;
  logic [WORD_INDEX_W-1:0] clear_word;
  logic                    bitmap_read;
  logic [BITMAP_ADDR_W-1:0] bitmap_read_address;
  logic                    head_read;
  logic [BITMAP_ADDR_W-1:0] head_read_address;
  logic                    released_write;
  logic [BITMAP_ADDR_W-1:0] released_write_address;
  word_t                   released_write_data;

  // Run the timer clock as the reorder unit does
  assign now_next = (run && !timers_stopped) ? now + 1'b1 : now;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now_next;
  end

  // Build the arrival outcome, classified after this cycle's release
  assign arrival_base = (release_valid && release_context == arrival_context) ? release_seq + 1'b1
                                                                               : next_seq[arrival_context];

  always_comb begin
    arrival.valid          = arrival_valid;
    arrival.context_id     = arrival_context;
    arrival.rebase         = !synced[arrival_context];
    arrival.rebase_seq     = arrival_rebase_seq;
    arrival.offset         = (arrival.rebase || arrival_slide) ? WINDOW_W'(REORDER_WINDOW - 1) : arrival_offset;
    arrival.word           = arrival_word;
    arrival.bank           = arrival_bank;
    arrival.slide          = arrival_slide && !arrival.rebase;
    arrival.slide_target   = arrival_base + arrival_slide_distance;
    arrival.slide_distance = arrival_slide_distance;
  end

  bvx_ero_context u_context (
    .clk(clk),
    .rst_n(rst_n),
    .now(now),
    .now_next(now_next),
    .time_advance(run && !timers_stopped),
    .now_ahead('{now + 1'b1, now + TIME_W'(2), now + TIME_W'(3)}),
    .timeout(timeout),
    .arrival(arrival),
    .arrival_case('{arrival, arrival, arrival}),
    .arrival_choice(3'b001),
    .seen_valid(seen_valid),
    .seen_context(seen_context),
    .point_valid(point_valid),
    .release_valid(release_valid),
    .release_context(release_context),
    .release_seq(release_seq),
    .start_valid(start_valid),
    .start_context(start_context),
    .handoff_valid(handoff_valid),
    .handoff_context(handoff.context_id),
    .handoff_floor(handoff_floor),
    .clear_valid(clear_valid),
    .clear_context(clear_context),
    .clear_word(clear_word),
    .empty_done(empty_done),
    .probe_done(probe_done),
    .overrun_valid(overrun_valid),
    .flushing(flushing),
    .unsync(unsync),
    .unsync_adapter(unsync_adapter),
    .overrun_context(overrun_context),
    .overrun_target(overrun_target),
    .head_changed(head_changed),
    .move_valid(move_valid),
    .move_context(move_context),
    .move_count(move_count),
    .idle(idle),
    .searching(searching),
    .floor(floor),
    .head_valid(head_valid),
    .synced(synced),
    .eligible(eligible),
    .expiring(expiring),
    .expiring_soon(expiring_soon),
    .expiring_later(expiring_later),
    .becoming(becoming),
    .forced(forced),
    .next_seq(next_seq),
    .head_offset(head_offset),
    .head_bank(head_bank),
    .summary(summary)
  );

  bvx_ero_release u_release (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .eligible(eligible),
    .expiring(expiring),
    .expiring_soon(expiring_soon),
    .expiring_later(expiring_later),
    .becoming(becoming),
    .next_seq(next_seq),
    .head_offset(head_offset),
    .head_bank(head_bank),
    .arrival_valid(head_changed),
    .arrival_context(arrival.context_id),
    .move_valid(move_valid),
    .move_context(move_context),
    .arrived_write(arrived_write),
    .arrived_write_address(arrived_write_address),
    .arrived_write_data(arrived_write_data),
    .bitmap_read(bitmap_read),
    .bitmap_read_address(bitmap_read_address),
    .arrived_data(arrived_data),
    .released_data(released_data),
    .search_read(search_read),
    .head_read(head_read),
    .head_read_address(head_read_address),
    .head_arrived_data(head_arrived_data),
    .head_released_data(head_released_data),
    .released_write(released_write),
    .released_write_address(released_write_address),
    .released_write_data(released_write_data),
    .release_room(release_room),
    .handoff_space(handoff_space),
    .release_valid(release_valid),
    .release_context(release_context),
    .release_seq(release_seq),
    .release_skip(release_skip),
    .release_bank(release_bank),
    .start_valid(start_valid),
    .start_context(start_context),
    .handoff_valid(handoff_valid),
    .burst_valid(burst_valid),
    .burst_context(burst_context),
    .burst_position(burst_position),
    .continue_valid(continue_valid),
    .start_seq(start_seq),
    .pending_valid(pending_valid),
    .pending_context(pending_context),
    .pending_index(pending_index),
    .clear_known(clear_known),
    .clear_wide(clear_wide),
    .clear_bits(clear_bits),
    .slide_valid(arrival.valid && arrival.slide),
    .slide_context(arrival.context_id),
    .slide_target(arrival.slide_target),
    .handoff(handoff),
    .clear_valid(clear_valid),
    .clear_context(clear_context),
    .clear_word(clear_word)
  );

  // Slide only as the arrival stage does
  logic slide_resting;
  logic slide_engine_clear;

  assign slide_resting = !(release_valid && release_context == arrival_context)
                         && (idle[arrival_context] || (searching[arrival_context]
                                                       && arrival_slide_distance <= SEQ_W'(floor[arrival_context])))
                         && (!head_valid[arrival_context]
                             || SEQ_W'(head_offset[arrival_context]) >= arrival_slide_distance);
  assign slide_engine_clear = burst_valid && burst_context == arrival_context
                              && (clear_known ? clear_below(clear_bits, clear_wide,
                                                            {1'b0, burst_position[BIT_W-1:0]}
                                                            + (BIT_W + 1)'(continue_valid),
                                                            arrival_slide_distance)
                                              : arrival_slide_distance == '0);

  // Start in reset and watch one context chosen by the solver
  logic                 started = 1'b0;
  logic [CONTEXT_W-1:0] watch_last;
  logic [TIMEOUT_W-1:0] timeout_last;

  always_ff @(posedge clk) begin
    started      <= 1'b1;
    watch_last   <= watch;
    timeout_last <= timeout;
  end

  // Drive the context inputs as the arrival stage, the head search and the restart unit may
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) begin
      assume (watch == watch_last);
      assume (timeout == timeout_last);
    end
    if (started && rst_n) begin
      // An overrun slides the window forward by less than half the number range, and only past
      // positions that hold no waiting cell
      if (arrival_valid && arrival_slide) begin
        assume (arrival_slide_distance != '0 && arrival_slide_distance <= SEQ_W'(HALF - REORDER_WINDOW));
        assume (slide_resting || slide_engine_clear);
      end

      // Every stored cell was seen by the arrival stage
      if (arrival_valid) assume (seen_valid && seen_context == arrival_context);

      // A search answers only a context that handed its burst off, one answer per context
      if (empty_done.valid) assume (searching[empty_done.context_id]);
      if (probe_done.valid) assume (searching[probe_done.context_id]);
      if (empty_done.valid && probe_done.valid) assume (empty_done.context_id != probe_done.context_id);

      // A restarted peer is unsynchronized once both its contexts are drained
      if (unsync) begin
        assume (idle[{1'b0, unsync_adapter}] && idle[{1'b1, unsync_adapter}]);
        assume (!head_valid[{1'b0, unsync_adapter}] && !head_valid[{1'b1, unsync_adapter}]);
        assume (!(arrival_valid && arrival_context[ADAPTER_W-1:0] == unsync_adapter));
      end
    end
  end

  // Follow the release point of the watched context from one cycle to the next
  logic [SEQ_W-1:0] next_last;
  logic             synced_last;
  logic             released_last;
  logic [SEQ_W-1:0] released_seq_last;
  logic [SEQ_W-1:0] release_distance;
  logic [SEQ_W-1:0] moved;
  logic [SEQ_W-1:0] past_release;

  logic ever_released;

  always_ff @(posedge clk) begin
    if (!rst_n) ever_released <= 1'b0;
    else if (release_valid && release_context == watch) ever_released <= 1'b1;
  end

  logic running_last;

  always_ff @(posedge clk) begin
    running_last      <= started && rst_n;
    next_last         <= next_seq[watch];
    synced_last       <= synced[watch];
    released_last     <= release_valid && release_context == watch;
    released_seq_last <= release_seq;
  end

  assign release_distance = release_seq - next_seq[release_context];
  assign moved            = next_seq[watch] - next_last;
  assign past_release     = next_seq[watch] - (released_seq_last + 1'b1);

  always_comb begin
    if (started && rst_n) begin
      // A release of the watched context lies at or above its release point, within the window
      if (release_valid && release_context == watch) begin
        assert (release_distance < SEQ_W'(REORDER_WINDOW));
        assert (synced[watch]);
      end

      // A cell of a burst leaves exactly at the release point
      if (release_valid && !start_valid && release_context == watch) assert (release_distance == '0);

      // The release point then passes the released cell, and moves back only at the rebase of an
      // unsynchronized context
      if (running_last && released_last) assert (past_release < SEQ_W'(HALF));
      if (running_last && synced_last) assert (moved < SEQ_W'(HALF));
    end
  end

  // Keep the burst at the release point of its context, and a fresh pick or staged start at its
  // head
  always_comb begin
    if (started && rst_n) begin
      if (u_release.active && u_release.active_context == watch) begin
        assert (u_release.position == next_seq[watch]);
        assert (u_context.state_q[watch] == CONTEXT_ACTIVE);
      end
      if (u_release.pick_valid && u_release.pick_fresh && u_release.pick_context == watch
          && eligible[watch]) begin
        assert (u_release.pick_seq == next_seq[watch] + SEQ_W'(head_offset[watch]));
      end
      if (u_release.staged_valid && u_release.staged_fresh && u_release.staged_context == watch
          && eligible[watch]) begin
        assert (u_release.staged_seq == next_seq[watch] + SEQ_W'(head_offset[watch]));
      end
      if (u_context.state_q[watch] == CONTEXT_ACTIVE) begin
        assert (u_release.active && u_release.active_context == watch);
      end
      if (!synced[watch]) assert (idle[watch] && !head_valid[watch]);
    end
  end

  // Reach a skew timeout, a slide, a rebase and a wrap of the sequence numbers
  always_comb begin
    if (started && rst_n) begin
      cover (start_valid && start_context == watch && release_skip != '0);
      cover (arrival.valid && arrival.slide && arrival.context_id == watch && u_release.active
             && u_release.active_context == watch);
      cover (arrival.valid && arrival.rebase && arrival.context_id == watch && ever_released);
      cover (release_valid && release_context == watch && release_seq < released_seq_last && released_last);
    end
  end

endmodule

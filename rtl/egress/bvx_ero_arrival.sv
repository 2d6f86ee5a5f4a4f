// Reorder arrival pipeline

module bvx_ero_arrival
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          run,
    input logic             [TIME_W-1:0] now,
    input logic                          drop_space,
          bvx_ecell_if.sink              cells,

    // Context state
    input logic [NUM_CONTEXTS-1:0] synced,
    input logic [NUM_CONTEXTS-1:0] idle,
    input logic [NUM_CONTEXTS-1:0] searching,
    input logic [    WINDOW_W-1:0] floor         [NUM_CONTEXTS],
    input logic                    engine_active,
    input logic [   CONTEXT_W-1:0] engine_context,
    input logic [       SEQ_W-1:0] engine_position,
    input logic [NUM_CONTEXTS-1:0] head_valid,
    input logic [NUM_CONTEXTS-1:0] flushing,
    input logic [    WINDOW_W-1:0] head_offset   [NUM_CONTEXTS],
    input logic [       SEQ_W-1:0] next_seq      [NUM_CONTEXTS],

    // Release decided this cycle, late, between the burst and the staged start
    input logic                 continue_valid,
    input logic                 start_valid,
    input logic [CONTEXT_W-1:0] start_context,
    input logic [    SEQ_W-1:0] start_seq,

    // Release of the previous cycle whose released bit is written in this cycle
    input logic                 pending_valid,
    input logic [CONTEXT_W-1:0] pending_context,
    input logic [ WINDOW_W-1:0] pending_index,

    // Waiting cells in the words kept by the burst, from its position word on
    input logic                   clear_known,
    input logic                   clear_wide,
    input logic [2*WORD_BITS-1:0] clear_bits,

    // Bitmap copies read by arrivals
    output logic                              bitmap_read,
    output logic          [BITMAP_ADDR_W-1:0] bitmap_read_address,
    input  arrival_word_t                     arrived_data,
    input  word_t                             released_data,

    // Released-bank write this cycle
    input logic                      released_write,
    input logic  [BITMAP_ADDR_W-1:0] released_write_address,
    input word_t                     released_write_data,

    // Arrived-bank write
    output logic                              arrived_write,
    output logic          [BITMAP_ADDR_W-1:0] arrived_write_address,
    output arrival_word_t                     arrived_write_data,

    // Window and descriptor writes
    input  logic                            window_free_bank        [WINDOW_HALVES],
    output logic                            window_write,
    output logic        [WINDOW_ADDR_W-1:0] window_write_address,
    output logic        [      ESLOT_W-1:0] window_write_data,
    output logic                            window_write_bank,
    output logic                            descriptor_write,
    output logic        [      ESLOT_W-1:0] descriptor_write_address,
    output descriptor_t                     descriptor_write_data,
    output logic        [       TIME_W-1:0] time_write_data,

    // Outcome
    output logic                            seen_valid,
    output logic            [CONTEXT_W-1:0] seen_context,
    output logic                            point_valid,
    output arrival_update_t                 update,
    output arrival_update_t                 update_case   [3],
    output logic            [          2:0] update_choice,
    output logic                            drop_valid,
    output logic            [  ESLOT_W-1:0] drop_slot,
    output logic                            drop_late,

    // Window overrun held at the input
    output logic                 overrun_event,
    output logic                 input_held,
    output logic                 overrun_valid,
    output logic [CONTEXT_W-1:0] overrun_context,
    output logic [    SEQ_W-1:0] overrun_target
);

  // Releases of this cycle, by what the cell's context does
  localparam int unsigned CASES = 3;
  localparam int unsigned CASE_NONE = 0;
  localparam int unsigned CASE_BURST = 1;
  localparam int unsigned CASE_START = 2;

  logic                              stage1_valid;
  egress_cell_t                      stage1_cell;
  logic                              middle_valid;
  egress_cell_t                      middle_cell;
  logic                              stage2_valid;

  // Reorder has no use for the receiving link
  // verilator lint_off UNUSEDSIGNAL
  egress_cell_t                      stage2_cell;
  // verilator lint_on UNUSEDSIGNAL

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

  // Word of the middle cell kept across a hold, and handed on to the second stage
  logic          [    CONTEXT_W-1:0] middle_context;
  logic          [BITMAP_ADDR_W-1:0] middle_address;
  logic                              middle_saved;
  arrival_word_t                     middle_arrived;
  word_t                             middle_released;
  arrival_word_t                     middle_arrived_now;
  word_t                             middle_released_now;
  logic                              stage2_saved;
  arrival_word_t                     stage2_arrived;
  word_t                             stage2_released;

  logic          [    CONTEXT_W-1:0] context_id;
  logic          [        SEQ_W-1:0] seq;
  logic          [BITMAP_ADDR_W-1:0] word_address;
  logic          [        BIT_W-1:0] bit_index;
  arrival_word_t                     arrived_word;
  word_t                             released_word;
  logic                              occupied;
  logic                              rebase;
  logic                              flushed;
  logic                              accept;
  logic                              hold;
  logic                              slide;
  logic          [        SEQ_W-1:0] target;
  logic          [        SEQ_W-1:0] target_distance;
  logic          [     WINDOW_W-1:0] offset_out;
  logic                              burst_here;
  logic                              start_here;
  logic                              pending_here;

  // Outcome for each release of this cycle that can touch the cell's context
  logic          [        SEQ_W-1:0] case_base               [CASES];
  logic          [        SEQ_W-1:0] case_offset             [CASES];
  logic          [        SEQ_W-1:0] case_distance           [CASES];
  logic          [     WINDOW_W-1:0] case_update_offset      [CASES];
  logic          [        CASES-1:0] case_released;
  logic          [        CASES-1:0] case_late;
  logic          [        CASES-1:0] case_overrun;
  logic          [        CASES-1:0] case_duplicate;
  logic          [        CASES-1:0] case_resting;
  logic          [        CASES-1:0] case_clear;
  logic          [        CASES-1:0] case_slide;
  logic          [        CASES-1:0] case_accept;
  logic          [        CASES-1:0] case_hold;
  logic                              held;
  logic                              flagged;
  arrival_word_t                     held_word;
  logic          [    CONTEXT_W-1:0] early_context;
  logic          [        SEQ_W-1:0] early_base;
  logic          [        SEQ_W-1:0] early_offset;
  logic          [        SEQ_W-1:0] idle_offset;
  logic          [        SEQ_W-1:0] idle_distance;
  logic                              early_synced;
  logic                              early_overrun;

  // Close the input a cycle ahead of a possible overrun, since ready comes from flops.
  assign cells.ready = run && drop_space && !flagged && !held;

  // Register admitted cells, holding every stage behind an overrun
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      middle_valid <= 1'b0;
      stage2_valid <= 1'b0;
      held         <= 1'b0;
      flagged      <= 1'b0;
    end else begin
      held    <= hold;
      flagged <= early_overrun;
      if (!hold) begin
        stage1_valid <= cells.valid && cells.ready;
        middle_valid <= stage1_valid;
        stage2_valid <= middle_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cells.valid && cells.ready) stage1_cell <= cells.info;
    if (stage1_valid && !hold) middle_cell <= stage1_cell;
    if (middle_valid && !hold) stage2_cell <= middle_cell;
    if (!held) held_word <= arrived_word;
  end

  // Flag a cell that may overrun once it reaches the second stage
  always_comb begin
    early_context = {middle_cell.multicast, middle_cell.src_adapter};
    early_base    = next_seq[early_context];
    early_synced  = synced[early_context];
    if (update.valid && update.rebase && update.context_id == early_context) begin
      early_base   = update.rebase_seq;
      early_synced = 1'b1;
    end
    early_offset = middle_cell.seq - early_base;
    early_overrun = middle_valid && early_synced && !early_offset[SEQ_W-1]
                    && (early_offset[SEQ_W-2:WINDOW_W] != '0);
  end

  // Read both banks of the cell's bitmap word, every cycle that the cell waits in the first stage
  assign bitmap_read = stage1_valid;
  assign bitmap_read_address = {
    stage1_cell.multicast, stage1_cell.src_adapter, stage1_cell.seq[WINDOW_W-1:BIT_W]
  };

  // Keep the writes of the two cycles that the read could not see
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_last_valid   <= 1'b0;
      released_last_valid  <= 1'b0;
      arrived_older_valid  <= 1'b0;
      released_older_valid <= 1'b0;
    end else begin
      arrived_last_valid   <= arrived_write;
      released_last_valid  <= released_write;
      arrived_older_valid  <= arrived_last_valid;
      released_older_valid <= released_last_valid;
    end
  end

  always_ff @(posedge clk) begin
    arrived_last_address   <= arrived_write_address;
    arrived_last_data      <= arrived_write_data;
    released_last_address  <= released_write_address;
    released_last_data     <= released_write_data;
    arrived_older_address  <= arrived_last_address;
    arrived_older_data     <= arrived_last_data;
    released_older_address <= released_last_address;
    released_older_data    <= released_last_data;
  end

  // A hold freezes the middle cell after its read, so its word arrives in the first held cycle.
  // Keep that word with every later write until the cell moves on.
  assign middle_context = {middle_cell.multicast, middle_cell.src_adapter};
  assign middle_address = {middle_context, middle_cell.seq[WINDOW_W-1:BIT_W]};

  always_comb begin
    middle_arrived_now  = middle_saved ? middle_arrived : arrived_data;
    middle_released_now = middle_saved ? middle_released : released_data;
    if (!middle_saved) begin
      if (arrived_older_valid && arrived_older_address == middle_address)
        middle_arrived_now = arrived_older_data;
      if (released_older_valid && released_older_address == middle_address)
        middle_released_now = released_older_data;
      if (arrived_last_valid && arrived_last_address == middle_address)
        middle_arrived_now = arrived_last_data;
      if (released_last_valid && released_last_address == middle_address)
        middle_released_now = released_last_data;
    end
    if (arrived_write && arrived_write_address == middle_address)
      middle_arrived_now = arrived_write_data;
    if (released_write && released_write_address == middle_address)
      middle_released_now = released_write_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      middle_saved <= 1'b0;
      stage2_saved <= 1'b0;
    end else if (!hold) begin
      middle_saved <= 1'b0;
      stage2_saved <= middle_valid && (held || middle_saved);
    end else begin
      middle_saved <= middle_saved || held;
    end
  end

  always_ff @(posedge clk) begin
    if (hold) begin
      middle_arrived  <= middle_arrived_now;
      middle_released <= middle_released_now;
    end else begin
      stage2_arrived  <= middle_arrived_now;
      stage2_released <= middle_released_now;
    end
  end

  // Forward bitmap writes
  assign context_id   = {stage2_cell.multicast, stage2_cell.src_adapter};
  assign seq          = stage2_cell.seq;
  assign word_address = {context_id, seq[WINDOW_W-1:BIT_W]};
  assign bit_index    = seq[BIT_W-1:0];

  // A held cell keeps the word it read, because no other arrival writes meanwhile.
  always_comb begin
    arrived_word = stage2_saved ? stage2_arrived : arrived_data;
    if (arrived_older_valid && arrived_older_address == word_address)
      arrived_word = arrived_older_data;
    if (arrived_last_valid && arrived_last_address == word_address)
      arrived_word = arrived_last_data;
    if (held) arrived_word = held_word;
    released_word = stage2_saved ? stage2_released : released_data;
    if (released_older_valid && released_older_address == word_address)
      released_word = released_older_data;
    if (released_last_valid && released_last_address == word_address)
      released_word = released_last_data;
  end

  // A released bit of the previous cycle that is written only now is applied here instead of
  // the write itself, whose data comes late from the release engine. The head released in this
  // cycle has not toggled its released bit yet, and the entry of a held cell is free once the
  // release point has reached its target.
  assign pending_here = pending_valid && pending_context == context_id
                        && pending_index == seq[WINDOW_W-1:0];
  assign occupied = (arrived_word.arrived[bit_index] ^ released_word[bit_index] ^ pending_here)
                    && !held;

  // Classify the cell for each release of this cycle, against the release point after it, and
  // choose late which one happened. Only the burst and the staged start release, each on its
  // own context.
  assign target = seq - SEQ_W'(REORDER_WINDOW - 1);
  assign rebase = !synced[context_id];
  assign case_base[CASE_NONE] = next_seq[context_id];
  assign case_base[CASE_BURST] = engine_position + 1'b1;
  assign case_base[CASE_START] = start_seq + 1'b1;
  assign case_released[CASE_NONE] = 1'b0;
  assign case_released[CASE_BURST] = engine_position[WINDOW_W-1:0] == seq[WINDOW_W-1:0];
  assign case_released[CASE_START] = start_seq[WINDOW_W-1:0] == seq[WINDOW_W-1:0];

  // Slide the window at once when nothing waits below the target of an idle context, or of a
  // context in its head search or burst when the target lies within what the engine has seen
  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam logic [BIT_W:0] AFTER = (c == CASE_BURST) ? 1 : 0;

    assign case_offset[c] = seq - case_base[c];
    assign case_distance[c] = target - case_base[c];
    assign case_late[c] = case_offset[c][SEQ_W-1];
    assign case_overrun[c] = !case_late[c] && (case_offset[c][SEQ_W-2:WINDOW_W] != '0);
    assign case_duplicate[c] = !case_late[c] && !case_overrun[c] && occupied && !case_released[c];
    assign case_resting[c] = (c == CASE_NONE)
                             && (idle[context_id] || (searching[context_id]
                                 && case_distance[c] <= SEQ_W'(floor[context_id])))
                             && (!head_valid[context_id]
                                 || SEQ_W'(head_offset[context_id]) >= case_distance[c]);
    assign case_clear[c] = engine_active && engine_context == context_id
                           && (clear_known ? clear_below(clear_bits, clear_wide,
                                                         {1'b0, engine_position[BIT_W-1:0]} + AFTER,
                                                         case_distance[c])
                                           : case_distance[c] == '0);
    assign case_slide[c] = case_overrun[c] && (case_resting[c] || case_clear[c]);
    assign case_accept[c] = stage2_valid && !flushed
                            && (rebase || case_slide[c]
                                || (!case_late[c] && !case_overrun[c] && !case_duplicate[c]));
    assign case_hold[c] = stage2_valid && !flushed && !rebase && case_overrun[c] && !case_slide[c];
    assign case_update_offset[c] = (rebase || case_slide[c]) ? WINDOW_W'(REORDER_WINDOW - 1)
                                                              : case_offset[c][WINDOW_W-1:0];
  end

  assign burst_here = continue_valid && engine_context == context_id;
  assign start_here = start_valid && start_context == context_id;

  always_comb begin
    if (burst_here) begin
      accept = case_accept[CASE_BURST];
      hold = case_hold[CASE_BURST];
      slide = case_slide[CASE_BURST];
      target_distance = case_distance[CASE_BURST];
      offset_out = case_update_offset[CASE_BURST];
    end else if (start_here) begin
      accept = case_accept[CASE_START];
      hold = case_hold[CASE_START];
      slide = case_slide[CASE_START];
      target_distance = case_distance[CASE_START];
      offset_out = case_update_offset[CASE_START];
    end else begin
      accept = case_accept[CASE_NONE];
      hold = case_hold[CASE_NONE];
      slide = case_slide[CASE_NONE];
      target_distance = case_distance[CASE_NONE];
      offset_out = case_update_offset[CASE_NONE];
    end
  end

  // Drop a new cell of a restarted peer, but store one already held so the flush can free it
  assign flushed = flushing[context_id] && !held;
  assign seen_valid = stage2_valid;
  assign seen_context = context_id;

  // Tell the picker of a cell that puts the head of an idle context at its release point, from
  // the release point before this cycle's release. Of the idle contexts only the staged start
  // can be released in this cycle, and the picker leaves that one out, so the release decision
  // stays off this path.
  assign idle_offset = seq - next_seq[context_id];
  assign idle_distance = target - next_seq[context_id];
  assign point_valid = stage2_valid && !flushed && synced[context_id] && idle[context_id]
                       && (idle_offset == '0
                           || (!idle_offset[SEQ_W-1] && idle_offset[SEQ_W-2:WINDOW_W] != '0
                               && head_valid[context_id]
                               && SEQ_W'(head_offset[context_id]) == idle_distance));

  // Write the window bank that no read takes this cycle, and record it with the arrival
  assign window_write_bank = window_free_bank[seq[0]];

  always_comb begin
    arrived_write_data = arrived_word;
    arrived_write_data.arrived[bit_index] = !arrived_word.arrived[bit_index];
    arrived_write_data.live[bit_index] = window_write_bank;
  end

  assign arrived_write = accept;
  assign arrived_write_address = word_address;

  assign window_write = accept;
  assign window_write_address = {context_id, seq[WINDOW_W-1:0]};
  assign window_write_data = stage2_cell.slot;

  assign descriptor_write = accept;
  assign descriptor_write_address = stage2_cell.slot;
  always_comb begin
    descriptor_write_data.dst_lane   = stage2_cell.dst_lane;
    descriptor_write_data.tclass     = stage2_cell.tclass;
    descriptor_write_data.multicast  = stage2_cell.multicast;
    descriptor_write_data.mc_group   = stage2_cell.mc_group;
    descriptor_write_data.packet_seq = stage2_cell.packet_seq;
    descriptor_write_data.cell_index = stage2_cell.cell_index;
    descriptor_write_data.first      = stage2_cell.first;
    descriptor_write_data.last       = stage2_cell.last;
    descriptor_write_data.length     = stage2_cell.length;
  end

  assign time_write_data = now;

  // Report the outcome of each case, and the one chosen
  assign update_choice[CASE_BURST] = burst_here;
  assign update_choice[CASE_START] = !burst_here && start_here;
  assign update_choice[CASE_NONE]  = !burst_here && !start_here;

  for (genvar c = 0; c < CASES; c++) begin : g_update
    always_comb begin
      update_case[c].valid = case_accept[c];
      update_case[c].context_id = context_id;
      update_case[c].rebase = rebase;
      update_case[c].rebase_seq = seq - SEQ_W'(REORDER_WINDOW - 1);
      update_case[c].offset = case_update_offset[c];
      update_case[c].word = seq[WINDOW_W-1:BIT_W];
      update_case[c].bank = window_write_bank;
      update_case[c].slide = case_slide[c] && !rebase;
      update_case[c].slide_target = target;
      update_case[c].slide_distance = case_distance[c];
    end
  end

  always_comb begin
    update.valid = accept;
    update.context_id = context_id;
    update.rebase = rebase;
    update.rebase_seq = seq - SEQ_W'(REORDER_WINDOW - 1);
    update.offset = offset_out;
    update.word = seq[WINDOW_W-1:BIT_W];
    update.bank = window_write_bank;
    update.slide = slide && !rebase;
    update.slide_target = target;
    update.slide_distance = target_distance;
  end

  assign drop_valid = stage2_valid && !accept && !hold;
  assign drop_slot = stage2_cell.slot;
  assign drop_late = drop_valid;

  // Hold an overrun until the release point reaches the target
  assign overrun_event = (hold && !held) || (accept && slide && !rebase && !held);
  assign input_held = held;

  always_ff @(posedge clk) begin
    if (!rst_n) overrun_valid <= 1'b0;
    else overrun_valid <= hold;
  end

  always_ff @(posedge clk) begin
    overrun_context <= context_id;
    overrun_target  <= seq - SEQ_W'(REORDER_WINDOW - 1);
  end

endmodule

// Egress reorder and reassembly

module bvx_ero
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  config_t                     cfg,
    input  logic                        timer_hold,
           bvx_ecell_if.sink            cells,
           bvx_epacket_if.reassembly    packets,
           bvx_egress_status_if.reorder status,
           bvx_table_if.owner           source_stats,
           bvx_peer_reset_if.unit       peer_reset,
           bvx_mc_done_if.reassembly    mc_done,
    output ero_events_t                 events
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned COPIES = 3;
  localparam int unsigned COPY_ARRIVAL = 0;
  localparam int unsigned COPY_ENGINE = 1;
  localparam int unsigned COPY_SEARCH = 2;

  typedef struct packed {
    logic [ESLOT_W-1:0]    head;
    logic [CELL_INDEX_W:0] cells;
  } chain_t;

  logic                                run;
  logic                                bitmap_init;
  logic            [BITMAP_ADDR_W-1:0] bitmap_init_address;
  logic                                reasm_init_done;
  logic            [       TIME_W-1:0] now;
  logic            [       TIME_W-1:0] now_next;
  logic            [       TIME_W-1:0] now_ahead                [3];
  logic                                time_advance;
  logic            [             15:0] stop_budget;
  logic                                timers_stopped;
  logic            [ NUM_CONTEXTS-1:0] expiring;
  logic            [ NUM_CONTEXTS-1:0] expiring_soon;
  logic            [ NUM_CONTEXTS-1:0]                expiring_later;
  logic            [ NUM_CONTEXTS-1:0] becoming;
  logic            [ NUM_CONTEXTS-1:0] forced;

  // Restart of a peer
  logic                                flush_active;
  logic            [    ADAPTER_W-1:0] flush_adapter;
  logic            [ NUM_CONTEXTS-1:0] flushing;
  logic                                unsync;
  logic                                reasm_reset;
  logic            [      REASM_W-1:0] reasm_reset_address;
  logic                                reasm_reset_taken;

  // Context table
  logic            [ NUM_CONTEXTS-1:0] synced;
  logic            [ NUM_CONTEXTS-1:0] eligible;
  logic            [        SEQ_W-1:0] next_seq                 [ NUM_CONTEXTS];
  logic            [     WINDOW_W-1:0] head_offset              [ NUM_CONTEXTS];
  word_t                               summary                  [ NUM_CONTEXTS];

  // Bitmap ports
  logic                                               search_read;
  logic            [BITMAP_ADDR_W-1:0]                search_read_address;
  logic                                               head_read;
  logic            [BITMAP_ADDR_W-1:0]                head_read_address;
  logic                                read_enable              [       COPIES];
  logic            [BITMAP_ADDR_W-1:0] read_address             [       COPIES];
  arrival_word_t                       arrived_data             [       COPIES];
  word_t                               released_data            [       COPIES];
  logic                                arrived_write;
  logic            [BITMAP_ADDR_W-1:0] arrived_write_address;
  arrival_word_t                       arrived_write_data;
  logic                                released_write;
  logic            [BITMAP_ADDR_W-1:0] released_write_address;
  word_t                               released_write_data;

  // Window and descriptor ports
  logic                                window_write;
  logic            [WINDOW_ADDR_W-1:0] window_write_address;
  logic            [      ESLOT_W-1:0] window_write_data;
  logic                                window_write_bank;
  logic                                window_read              [WINDOW_HALVES];
  logic            [  HALF_ADDR_W-1:0] window_read_address      [WINDOW_HALVES];
  logic                                window_read_bank         [WINDOW_HALVES];
  logic                                window_free_bank         [WINDOW_HALVES];
  logic            [      ESLOT_W-1:0] window_data              [WINDOW_HALVES];
  logic            [       TIME_W-1:0] time_write_data;
  logic                                time_read;
  logic            [      ESLOT_W-1:0] time_read_address;
  logic            [       TIME_W-1:0] time_data;
  logic                                descriptor_write;
  logic            [      ESLOT_W-1:0] descriptor_write_address;
  descriptor_t                         descriptor_write_data;
  logic                                descriptor_read;
  logic            [      ESLOT_W-1:0] descriptor_read_address;
  descriptor_t                         descriptor_data;

  // Arrival outcome
  arrival_update_t                     arrival_update;
  arrival_update_t                     arrival_case             [3];
  logic            [              2:0] arrival_choice;
  logic                                seen_valid;
  logic            [    CONTEXT_W-1:0] seen_context;
  logic                                point_valid;
  logic                                drop_valid;
  logic            [      ESLOT_W-1:0] drop_slot;
  logic                                drop_late;
  logic                                overrun_event;
  logic                                overrun_valid;
  logic            [    CONTEXT_W-1:0] overrun_context;
  logic            [        SEQ_W-1:0] overrun_target;
  logic                                head_changed;
  logic                                move_valid;
  logic            [    CONTEXT_W-1:0] move_context;
  logic            [ NUM_CONTEXTS-1:0] idle;
  logic            [ NUM_CONTEXTS-1:0] searching;
  logic            [     WINDOW_W-1:0] floor                    [ NUM_CONTEXTS];
  logic            [     WINDOW_W-1:0] handoff_floor;
  logic                                burst_valid;
  logic            [    CONTEXT_W-1:0] burst_context;
  logic            [        SEQ_W-1:0] burst_position;
  logic                                continue_valid;
  logic            [        SEQ_W-1:0] start_seq;
  logic                                pending_valid;
  logic            [    CONTEXT_W-1:0] pending_context;
  logic            [     WINDOW_W-1:0] pending_index;
  logic                                clear_known;
  logic                                clear_wide;
  logic            [  2*WORD_BITS-1:0] clear_bits;
  logic            [ NUM_CONTEXTS-1:0] head_valid;
  logic                                input_held;
  logic            [        SEQ_W-1:0] move_count;

  // Engine
  logic                                release_valid;
  logic            [    CONTEXT_W-1:0] release_context;
  logic            [        SEQ_W-1:0] release_seq;
  logic            [     WINDOW_W-1:0] release_skip;
  logic                                release_bank;
  logic            [ NUM_CONTEXTS-1:0] head_bank;
  logic                                start_valid;
  logic            [    CONTEXT_W-1:0] start_context;
  logic                                handoff_valid;
  handoff_t                            handoff;
  logic                                clear_valid;
  logic            [    CONTEXT_W-1:0] clear_context;
  logic            [ WORD_INDEX_W-1:0] clear_word;
  logic            [WINDOW_HALVES-1:0]                release_space;
  logic                                handoff_space;
  logic                                probe_space;
  logic                                probe_valid;
  token_t                              probe;
  completion_t                         empty_done;
  completion_t                         probe_done;

  // Reassembly
  logic                                cell_space;
  logic                                release_cell_valid;
  release_cell_t                       release_cell;
  logic                                reasm_packet_valid;
  egress_packet_t                      reasm_packet;
  logic                                reasm_free_valid;
  logic            [      ESLOT_W-1:0] reasm_free_head;
  logic            [   CELL_INDEX_W:0] reasm_free_cells;
  logic                                reasm_dropped;
  logic                                reasm_claim;
  logic                                done_multicast;
  logic            [    ADAPTER_W-1:0] done_source;
  logic            [      CLASS_W-1:0] done_class;
  logic                                done_old_valid;
  logic            [        SEQ_W-1:0] done_old_seq;
  logic                                done_new_valid;
  logic            [        SEQ_W-1:0] done_new_seq;
  logic                                done_space;
  logic                                done_overflow;

  // Output queues
  logic            [      COUNT_W-1:0] drop_count;
  logic                                drop_in_ready;
  logic                                chain_in_ready;
  logic                                packet_in_ready;
  logic                                drop_queue_valid;
  logic                                drop_queue_ready;
  logic            [      ESLOT_W-1:0] drop_queue_slot;
  logic            [      COUNT_W-1:0] chain_count;
  logic                                chain_queue_valid;
  logic                                chain_queue_ready;
  chain_t                              chain_queue_head;
  logic            [      COUNT_W-1:0] packet_count;
  logic            [    ADAPTER_W-1:0] skip_source;
  logic                                free_locked;
  logic            [SOURCE_EVENTS-1:0] source_event_valid;
  logic            [SOURCE_EVENTS-1:0][ADAPTER_W-1:0] source_event_source;
  logic                                free_from_chain;
  logic                                prefer_chain;

  // Clear both bitmap banks after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bitmap_init         <= 1'b1;
      bitmap_init_address <= '0;
    end else if (bitmap_init) begin
      bitmap_init_address <= bitmap_init_address + 1'b1;
      if (bitmap_init_address == BITMAP_ADDR_W'(BITMAP_DEPTH - 1)) bitmap_init <= 1'b0;
    end
  end

  assign run = cfg.run && !bitmap_init && reasm_init_done;

  // Count time only while the adapter is not holding cells back. A hold by admission or link
  // flow control may stop the clock only while its budget lasts, so a stuck plane cannot hold
  // every gap open. The overrun stall always ends by itself and is not charged.
  assign timers_stopped = input_held || (timer_hold && stop_budget != '0);
  assign time_advance = run && !timers_stopped;
  assign now_next = time_advance ? now_ahead[0] : now;

  // Spend the budget on stopped cycles and restore it in any cycle without a hold
  always_ff @(posedge clk) begin
    if (!rst_n) stop_budget <= '0;
    else if (!timer_hold || stop_budget > cfg.ero_stop_limit) stop_budget <= cfg.ero_stop_limit;
    else if (run && !input_held && stop_budget != '0) stop_budget <= stop_budget - 1'b1;
  end

  // Keep the next three clock values in flops, so that the deadline compares of the context
  // table start from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      for (int ahead = 0; ahead < 3; ahead++) now_ahead[ahead] <= TIME_W'(ahead + 1);
    end else begin
      now <= now_next;
      if (time_advance) begin
        for (int ahead = 0; ahead < 3; ahead++) now_ahead[ahead] <= now_ahead[ahead] + 1'b1;
      end
    end
  end

  // Bitmap banks, one copy per reader, read data two cycles after the request
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_bitmap
    bvx_ram_1r1w #(
        .DEPTH(BITMAP_DEPTH),
        .WIDTH($bits(arrival_word_t)),
        .READ_LATENCY(1),
        .PIN_FLOPS(1'b1)
    ) u_arrived (
        .clk(clk),
        .rst_n(rst_n),
        .write(bitmap_init || arrived_write),
        .write_address(bitmap_init ? bitmap_init_address : arrived_write_address),
        .write_data(bitmap_init ? '0 : arrived_write_data),
        .read(read_enable[copy]),
        .read_address(read_address[copy]),
        .read_data(arrived_data[copy])
    );

    bvx_ram_1r1w #(
        .DEPTH(BITMAP_DEPTH),
        .WIDTH(WORD_BITS),
        .READ_LATENCY(1),
        .PIN_FLOPS(1'b1)
    ) u_released (
        .clk(clk),
        .rst_n(rst_n),
        .write(bitmap_init || released_write),
        .write_address(bitmap_init ? bitmap_init_address : released_write_address),
        .write_data(bitmap_init ? '0 : released_write_data),
        .read(read_enable[copy]),
        .read_address(read_address[copy]),
        .read_data(released_data[copy])
    );
  end

  // Slot of each waiting cell, by sequence parity, on two full-depth one-port banks per half.
  // The arrival table word records the bank of every entry, so no live-bit flops are needed.
  for (genvar half = 0; half < WINDOW_HALVES; half++) begin : g_window
    bvx_ero_banks #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(ESLOT_W)
    ) u_window (
        .clk(clk),
        .rst_n(rst_n),
        .write(window_write && window_write_address[0] == 1'(half)),
        .write_bank(window_write_bank),
        .write_address(window_write_address[WINDOW_ADDR_W-1:1]),
        .write_data(window_write_data),
        .read(window_read[half]),
        .read_bank(window_read_bank[half]),
        .read_address(window_read_address[half]),
        .read_data(window_data[half])
    );
  end

  // Cell descriptor by slot
  bvx_ero_table #(
      .DEPTH(EGR_SLOTS),
      .WIDTH($bits(descriptor_t))
  ) u_descriptor (
      .clk(clk),
      .rst_n(rst_n),
      .write(descriptor_write),
      .write_address(descriptor_write_address),
      .write_data(descriptor_write_data),
      .read(descriptor_read),
      .read_address(descriptor_read_address),
      .read_data(descriptor_data)
  );

  // Arrival time by slot
  bvx_ero_table #(
      .DEPTH(EGR_SLOTS),
      .WIDTH(TIME_W)
  ) u_arrival_time (
      .clk(clk),
      .rst_n(rst_n),
      .write(descriptor_write),
      .write_address(descriptor_write_address),
      .write_data(time_write_data),
      .read(time_read),
      .read_address(time_read_address),
      .read_data(time_data)
  );

  // Arrivals
  bvx_ero_arrival u_arrival (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .now(now),
      .drop_space(drop_count <= COUNT_W'(QUEUE_DEPTH - 3)),
      .cells(cells),
      .synced(synced),
      .idle(idle),
      .searching(searching),
      .floor(floor),
      .engine_active(burst_valid),
      .engine_context(burst_context),
      .engine_position(burst_position),
      .head_valid(head_valid),
      .flushing(flushing),
      .head_offset(head_offset),
      .next_seq(next_seq),
      .continue_valid(continue_valid),
      .start_valid(start_valid),
      .start_context(start_context),
      .start_seq(start_seq),
      .pending_valid(pending_valid),
      .pending_context(pending_context),
      .pending_index(pending_index),
      .clear_known(clear_known),
      .clear_wide(clear_wide),
      .clear_bits(clear_bits),
      .bitmap_read(read_enable[COPY_ARRIVAL]),
      .bitmap_read_address(read_address[COPY_ARRIVAL]),
      .arrived_data(arrived_data[COPY_ARRIVAL]),
      .released_data(released_data[COPY_ARRIVAL]),
      .released_write(released_write),
      .released_write_address(released_write_address),
      .released_write_data(released_write_data),
      .arrived_write(arrived_write),
      .arrived_write_address(arrived_write_address),
      .arrived_write_data(arrived_write_data),
      .window_free_bank(window_free_bank),
      .window_write(window_write),
      .window_write_address(window_write_address),
      .window_write_data(window_write_data),
      .window_write_bank(window_write_bank),
      .descriptor_write(descriptor_write),
      .descriptor_write_address(descriptor_write_address),
      .descriptor_write_data(descriptor_write_data),
      .time_write_data(time_write_data),
      .seen_valid(seen_valid),
      .seen_context(seen_context),
      .point_valid(point_valid),
      .update(arrival_update),
      .update_case(arrival_case),
      .update_choice(arrival_choice),
      .drop_valid(drop_valid),
      .drop_slot(drop_slot),
      .drop_late(drop_late),
      .overrun_event(overrun_event),
      .input_held(input_held),
      .overrun_valid(overrun_valid),
      .overrun_context(overrun_context),
      .overrun_target(overrun_target)
  );

  // Offsets a burst end has ruled out, up to its next cell or the end of the words it held
  assign handoff_floor = handoff.found ? handoff.offset
                         : {handoff.first_word - handoff.position[WINDOW_W-1:BIT_W], BIT_W'(0)}
                           - WINDOW_W'(handoff.position[BIT_W-1:0]);

  // Context table
  bvx_ero_context u_context (
      .clk(clk),
      .rst_n(rst_n),
      .now(now),
      .now_next(now_next),
      .time_advance(time_advance),
      .now_ahead(now_ahead),
      .timeout(cfg.ero_skew_timeout),
      .arrival(arrival_update),
      .arrival_case(arrival_case),
      .arrival_choice(arrival_choice),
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
      .unsync_adapter(flush_adapter),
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

  // Release engine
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
      .arrival_context(arrival_update.context_id),
      .move_valid(move_valid),
      .move_context(move_context),
      .arrived_write(arrived_write),
      .arrived_write_address(arrived_write_address),
      .arrived_write_data(arrived_write_data),
      .bitmap_read(read_enable[COPY_ENGINE]),
      .bitmap_read_address(read_address[COPY_ENGINE]),
      .arrived_data(arrived_data[COPY_ENGINE]),
      .released_data(released_data[COPY_ENGINE]),
      .search_read(search_read),
      .head_read(head_read),
      .head_read_address(head_read_address),
      .head_arrived_data(arrived_data[COPY_SEARCH]),
      .head_released_data(released_data[COPY_SEARCH]),
      .released_write(released_write),
      .released_write_address(released_write_address),
      .released_write_data(released_write_data),
      .release_room(release_space),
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
      .slide_valid(arrival_update.valid && arrival_update.slide),
      .slide_context(arrival_update.context_id),
      .slide_target(arrival_update.slide_target),
      .handoff(handoff),
      .clear_valid(clear_valid),
      .clear_context(clear_context),
      .clear_word(clear_word)
  );

  // Lend the copy of the head search to the release engine for head reads
  assign read_enable[COPY_SEARCH]  = search_read || head_read;
  assign read_address[COPY_SEARCH] = search_read ? search_read_address : head_read_address;

  // Head search
  bvx_ero_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .handoff_valid(handoff_valid),
      .handoff(handoff),
      .handoff_space(handoff_space),
      .summary(summary),
      .bitmap_read(search_read),
      .bitmap_read_address(search_read_address),
      .arrived_data(arrived_data[COPY_SEARCH]),
      .released_data(released_data[COPY_SEARCH]),
      .arrived_write(arrived_write),
      .arrived_write_address(arrived_write_address),
      .arrived_write_data(arrived_write_data),
      .released_write(released_write),
      .released_write_address(released_write_address),
      .released_write_data(released_write_data),
      .probe_space(probe_space),
      .probe_valid(probe_valid),
      .probe(probe),
      .empty_done(empty_done)
  );

  // Window and descriptor reads
  bvx_ero_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .release_valid(release_valid),
      .release_context(release_context),
      .release_index(release_seq[WINDOW_W-1:0]),
      .release_bank(release_bank),
      .release_flushed(flushing[release_context]),
      .release_space(release_space),
      .probe_valid(probe_valid),
      .probe(probe),
      .probe_space(probe_space),
      .cell_space(cell_space),
      .window_read(window_read),
      .window_read_address(window_read_address),
      .window_read_bank(window_read_bank),
      .write_bank(window_free_bank),
      .window_data(window_data),
      .descriptor_read(descriptor_read),
      .descriptor_read_address(descriptor_read_address),
      .descriptor_data(descriptor_data),
      .time_read(time_read),
      .time_read_address(time_read_address),
      .time_data(time_data),
      .cell_valid(release_cell_valid),
      .released_cell(release_cell),
      .probe_done(probe_done)
  );

  // Reassembly
  bvx_ero_reasm u_reasm (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(reasm_init_done),
      .run(run),
      .now(now),
      .timeout(cfg.ero_reassembly_timeout),
      .timeout_claim(reasm_claim),
      .expire_space(chain_count <= COUNT_W'(QUEUE_DEPTH - 3) && done_space),
      .restart_valid(reasm_reset),
      .restart_address(reasm_reset_address),
      .restart_taken(reasm_reset_taken),
      .cell_valid(release_cell_valid),
      .released_cell(release_cell),
      .link_valid(packets.link_valid),
      .link_from(packets.link_from),
      .link_to(packets.link_to),
      .packet_valid(reasm_packet_valid),
      .packet(reasm_packet),
      .free_valid(reasm_free_valid),
      .free_head(reasm_free_head),
      .free_cells(reasm_free_cells),
      .packet_dropped(reasm_dropped),
      .done_multicast(done_multicast),
      .done_source(done_source),
      .done_class(done_class),
      .done_old_valid(done_old_valid),
      .done_old_seq(done_old_seq),
      .done_new_valid(done_new_valid),
      .done_new_seq(done_new_seq)
  );

  // Report lossless multicast packets to the permit unit
  bvx_ero_done u_done (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cfg.mc_permit_enable),
      .lossless(cfg.lossless),
      .multicast(done_multicast),
      .source(done_source),
      .tclass(done_class),
      .old_valid(done_old_valid),
      .old_seq(done_old_seq),
      .new_valid(done_new_valid),
      .new_seq(done_new_seq),
      .mc_done(mc_done),
      .space(done_space),
      .overflow(done_overflow)
  );

  // Leave room for every cell between the release decision and reassembly, and for a timeout
  assign cell_space = (packet_count <= COUNT_W'(QUEUE_DEPTH - 10))
                      && (chain_count <= COUNT_W'(QUEUE_DEPTH - 10)) && done_space && !reasm_claim;

  // Queue whole packets
  bvx_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(egress_packet_t))
  ) u_packet_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(reasm_packet_valid),
      .in_ready(packet_in_ready),
      .in_data(reasm_packet),
      .out_valid(packets.packet_valid),
      .out_ready(packets.packet_ready),
      .out_data(packets.packet),
      .count(packet_count)
  );

  // Queue dropped cells and broken packets
  bvx_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ESLOT_W)
  ) u_drop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(drop_valid),
      .in_ready(drop_in_ready),
      .in_data(drop_slot),
      .out_valid(drop_queue_valid),
      .out_ready(drop_queue_ready),
      .out_data(drop_queue_slot),
      .count(drop_count)
  );

  bvx_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(chain_t))
  ) u_chain_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(reasm_free_valid),
      .in_ready(chain_in_ready),
      .in_data({reasm_free_head, reasm_free_cells}),
      .out_valid(chain_queue_valid),
      .out_ready(chain_queue_ready),
      .out_data(chain_queue_head),
      .count(chain_count)
  );

  // Alternate the two free sources and hold an offer until taken
  assign free_from_chain = free_locked ? prefer_chain
                           : chain_queue_valid && (!drop_queue_valid || prefer_chain);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_locked  <= 1'b0;
      prefer_chain <= 1'b0;
    end else begin
      free_locked <= packets.free_valid && !packets.free_ready;
      if (packets.free_valid && packets.free_ready) prefer_chain <= !free_from_chain;
      else if (packets.free_valid) prefer_chain <= free_from_chain;
    end
  end

  assign packets.free_valid = chain_queue_valid || drop_queue_valid;
  assign packets.free_head  = free_from_chain ? chain_queue_head.head : drop_queue_slot;
  assign packets.free_cells = free_from_chain ? chain_queue_head.cells : (CELL_INDEX_W + 1)'(1);
  assign chain_queue_ready  = packets.free_ready && free_from_chain;
  assign drop_queue_ready   = packets.free_ready && !free_from_chain;

  // Flush the contexts of a restarted peer, then reset its reassembly contexts
  bvx_ero_restart u_restart (
      .clk(clk),
      .rst_n(rst_n),
      .peer_reset(peer_reset),
      .idle(idle),
      .head_valid(head_valid),
      .input_held(input_held),
      .held_source(overrun_context[ADAPTER_W-1:0]),
      .flush_active(flush_active),
      .flush_adapter(flush_adapter),
      .flushing(flushing),
      .unsync(unsync),
      .reasm_reset(reasm_reset),
      .reasm_reset_address(reasm_reset_address),
      .reasm_reset_taken(reasm_reset_taken)
  );

  // Report skipped numbers one per cycle
  bvx_ero_skip u_skip (
      .clk(clk),
      .rst_n(rst_n),
      .add_valid(release_valid && release_skip != '0 && !release_context[CONTEXT_W-1]
                 && !flushing[release_context]),
      .add_context(release_context[ADAPTER_W-1:0]),
      .add_count(release_skip),
      .move_valid(move_valid && !move_context[CONTEXT_W-1]),
      .move_context(move_context[ADAPTER_W-1:0]),
      .move_count(move_count),
      .skip_valid(status.skip_valid),
      .skip_context(skip_source)
  );

  assign status.skip_source = skip_source;

  // Count reorder events per source. A head released past a gap counts as timed out unless an
  // overrun target forced it out, which the overrun count already covers.
  assign source_event_valid[SOURCE_LATE] = drop_late;
  assign source_event_source[SOURCE_LATE] = seen_context[ADAPTER_W-1:0];
  assign source_event_valid[SOURCE_SKIPPED] = status.skip_valid;
  assign source_event_source[SOURCE_SKIPPED] = skip_source;
  assign source_event_valid[SOURCE_TIMED_OUT] = start_valid && release_skip != '0
                                                && !release_context[CONTEXT_W-1]
                                                && !forced[release_context]
                                                && !flushing[release_context];
  assign source_event_source[SOURCE_TIMED_OUT] = release_context[ADAPTER_W-1:0];
  assign source_event_valid[SOURCE_OVERRUN] = overrun_event;
  assign source_event_source[SOURCE_OVERRUN] = seen_context[ADAPTER_W-1:0];

  bvx_ero_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .event_valid(source_event_valid),
      .event_source(source_event_source),
      .read_port(source_stats)
  );

  // Count events
  always_comb begin
    events.window_overrun = overrun_event;
    events.packet_dropped = reasm_dropped;
    events.cell_skipped   = status.skip_valid;
    events.cell_late      = drop_late;
  end

endmodule

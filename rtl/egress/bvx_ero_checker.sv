// Reorder and reassembly checker

module bvx_ero_checker
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              run,
    input logic                              cell_valid,
    input logic                              cell_ready,
    input logic           [     ESLOT_W-1:0] cell_slot,
    input logic                              link_valid,
    input logic           [     ESLOT_W-1:0] link_from,
    input logic           [     ESLOT_W-1:0] link_to,
    input logic                              packet_valid,
    input logic                              packet_ready,
    input egress_packet_t                    packet,
    input logic                              free_valid,
    input logic                              free_ready,
    input logic           [     ESLOT_W-1:0] free_head,
    input logic           [  CELL_INDEX_W:0] free_cells,
    input logic                              release_valid,
    input logic           [   CONTEXT_W-1:0] release_context,
    input logic           [       SEQ_W-1:0] release_seq,
    input logic                              start_valid,
    input logic           [   CONTEXT_W-1:0] start_context,
    input logic           [NUM_CONTEXTS-1:0] synced,
    input logic           [NUM_CONTEXTS-1:0] eligible,
    input logic           [       SEQ_W-1:0] next_seq         [NUM_CONTEXTS],
    input logic                              queue_overflow,
    input logic                              arrival_hold,
    input logic                              input_held,
    input logic                              release_open,
    input logic                              search_read_valid,
    input word_t                             search_word,
    input logic                              restart_request,
    input logic           [   ADAPTER_W-1:0] restart_adapter,
    input logic                              restart_done,
    input logic                              flush_active,
    input logic           [   ADAPTER_W-1:0] flush_adapter,
    input logic                              unsync,
    input logic                              packet_from_flushed
);

  logic               held             [EGR_SLOTS];
  logic [ESLOT_W-1:0] next_slot        [EGR_SLOTS];
  logic               taken_twice;
  logic               returned_unheld;
  logic [  SEQ_W-1:0] release_distance;

  // Follow slot ownership from admission to enqueue or free
  always_ff @(posedge clk) begin
    logic [ESLOT_W-1:0] slot;
    if (!rst_n) begin
      for (int index = 0; index < EGR_SLOTS; index++) held[index] <= 1'b0;
      taken_twice     <= 1'b0;
      returned_unheld <= 1'b0;
    end else begin
      taken_twice     <= 1'b0;
      returned_unheld <= 1'b0;
      if (link_valid) next_slot[link_from] <= link_to;
      if (packet_valid && packet_ready) begin
        slot = packet.head;
        for (int index = 0; index <= int'(packet.cells) - 1; index++) begin
          if (!held[slot]) returned_unheld <= 1'b1;
          held[slot] <= 1'b0;
          slot = (link_valid && link_from == slot) ? link_to : next_slot[slot];
        end
      end
      if (free_valid && free_ready) begin
        slot = free_head;
        for (int index = 0; index <= int'(free_cells) - 1; index++) begin
          if (!held[slot]) returned_unheld <= 1'b1;
          held[slot] <= 1'b0;
          slot = (link_valid && link_from == slot) ? link_to : next_slot[slot];
        end
      end
      if (cell_valid && cell_ready) begin
        if (held[cell_slot]) taken_twice <= 1'b1;
        held[cell_slot] <= 1'b1;
      end
    end
  end

  // Every slot leaves exactly once
  a_slot_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) !taken_twice);

  a_slot_returned_once :
  assert property (@(posedge clk) disable iff (!rst_n) !returned_unheld);

  // Nothing taken before the run
  a_idle_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !cell_ready && !release_valid);

  // Outputs held until taken
  bvx_handshake_checker #(
      .WIDTH($bits(egress_packet_t))
  ) u_packet_handshake (
      .clk(clk),
      .rst_n(rst_n),
      .valid(packet_valid),
      .ready(packet_ready),
      .payload(packet)
  );

  bvx_handshake_checker #(
      .WIDTH(ESLOT_W + CELL_INDEX_W + 1)
  ) u_free_handshake (
      .clk(clk),
      .rst_n(rst_n),
      .valid(free_valid),
      .ready(free_ready),
      .payload({free_head, free_cells})
  );

  // Releases stay in sequence order within the window
  assign release_distance = release_seq - next_seq[release_context];

  a_release_synced :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> synced[release_context]);

  a_release_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> release_distance < SEQ_W'(REORDER_WINDOW));

  a_burst_at_release_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !start_valid |-> release_distance == '0);

  // The release point passes each released cell and moves back only at a rebase, which takes
  // an unsynchronized context. The values of the last cycle are kept in flops, because Verilator
  // takes no $past of an element of an unpacked array.
  localparam logic [SEQ_W-1:0] HALF_RANGE = SEQ_W'(2 ** (SEQ_W - 1));

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_release_point
    logic             checked;
    logic             synced_before;
    logic             released_before;
    logic [SEQ_W-1:0] next_before;
    logic [SEQ_W-1:0] released_seq_before;

    always_ff @(posedge clk) begin
      if (!rst_n) checked <= 1'b0;
      else checked <= 1'b1;
      synced_before       <= synced[c];
      released_before     <= release_valid && release_context == CONTEXT_W'(c);
      next_before         <= next_seq[c];
      released_seq_before <= release_seq;
    end

    a_release_point_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && synced_before |-> next_seq[c] - next_before < HALF_RANGE);

    a_release_point_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && released_before |-> next_seq[c] - released_seq_before - 1'b1 < HALF_RANGE);
  end

  a_start_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> eligible[start_context]);

  a_one_release_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> release_valid);

  // The input is closed before an overrun holds the arrival stages
  a_closed_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_hold |-> !(cell_valid && cell_ready));

  // A held overrun waits only for releases below its target, and no arrival comes in meanwhile,
  // so an engine with room never goes this long without a release
  localparam int unsigned HELD_QUIET_LIMIT = 256;
  localparam int unsigned HELD_QUIET_W = $clog2(HELD_QUIET_LIMIT + 1);

  logic [HELD_QUIET_W-1:0] held_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) held_quiet <= '0;
    else if (!input_held || !release_open || release_valid) held_quiet <= '0;
    else if (held_quiet != HELD_QUIET_W'(HELD_QUIET_LIMIT)) held_quiet <= held_quiet + 1'b1;
  end

  a_held_input_released :
  assert property (@(posedge clk) disable iff (!rst_n) held_quiet != HELD_QUIET_W'(HELD_QUIET_LIMIT));

  // Queues sized by their room checks never overflow
  a_no_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow);

  // A busy summary bit always names a busy word
  a_summary_exact :
  assert property (@(posedge clk) disable iff (!rst_n) search_read_valid |-> search_word != '0);

  // Last peer asked for a restart. A time-out of the handshake withdraws the request, and the
  // late done that follows still answers it.
  logic                 restart_asked;
  logic [ADAPTER_W-1:0] restart_asked_adapter;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_asked         <= 1'b0;
      restart_asked_adapter <= '0;
    end else if (restart_done) begin
      restart_asked <= 1'b0;
    end else if (restart_request) begin
      restart_asked         <= 1'b1;
      restart_asked_adapter <= restart_adapter;
    end
  end

  // A peer restart answers only its own request, and no packet of the peer leaves once its
  // windows are drained
  a_restart_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_done |-> restart_asked && (flush_adapter == restart_asked_adapter)
                       && (!restart_request || (restart_adapter == flush_adapter)));

  a_restart_adapter_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_active && restart_request |-> restart_adapter == flush_adapter);

  a_restart_no_packet :
  assert property (@(posedge clk) disable iff (!rst_n) !packet_from_flushed);

  a_restart_unsync_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      unsync |-> !eligible[{1'b0, flush_adapter}] && !eligible[{1'b1, flush_adapter}]);

  // No unknown control
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {release_valid, start_valid, link_valid, packet_valid, free_valid}
  ));

endmodule

bind bvx_ero bvx_ero_checker u_ero_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .cell_valid(cells.valid),
    .cell_ready(cells.ready),
    .cell_slot(cells.info.slot),
    .link_valid(packets.link_valid),
    .link_from(packets.link_from),
    .link_to(packets.link_to),
    .packet_valid(packets.packet_valid),
    .packet_ready(packets.packet_ready),
    .packet(packets.packet),
    .free_valid(packets.free_valid),
    .free_ready(packets.free_ready),
    .free_head(packets.free_head),
    .free_cells(packets.free_cells),
    .release_valid(release_valid),
    .release_context(release_context),
    .release_seq(release_seq),
    .start_valid(start_valid),
    .start_context(start_context),
    .synced(synced),
    .eligible(eligible),
    .next_seq(next_seq),
    .queue_overflow((drop_valid && !drop_in_ready) || (reasm_free_valid && !chain_in_ready)
                    || (reasm_packet_valid && !packet_in_ready)
                    || (u_output.probe_valid && !u_output.probe_in_ready)
                    || (handoff_valid && !handoff_space) || done_overflow),
    .arrival_hold(u_arrival.hold),
    .input_held(input_held),
    .release_open(run && (&release_space) && handoff_space),
    .search_read_valid(u_search.stage_valid && u_search.stage_read),
    .search_word(u_search.result_word),
    .restart_request(peer_reset.request),
    .restart_adapter(peer_reset.adapter),
    .restart_done(peer_reset.done),
    .flush_active(flush_active),
    .flush_adapter(flush_adapter),
    .unsync(unsync),
    .packet_from_flushed(reasm_packet_valid && (reasm_reset || peer_reset.done)
                         && reasm_packet.src_adapter == flush_adapter)
);

// Ingress buffer manager checker

module bvx_ibm_checker
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
(
  input logic                                        clk,
  input logic                                        rst_n,
  input logic                                        init_done,
  input logic          [           1:0]              free_valid,
  input logic          [           1:0][ISLOT_W-1:0] free_slot,
  input logic          [           1:0]              free_pop,
  input logic                                        cell_write,
  input logic          [   ISLOT_W-1:0]              cell_slot,
  input logic                                        tail_write,
  input logic          [   ISLOT_W-1:0]              tail_slot,
  input logic                                        read_issue,
  input logic          [   ISLOT_W-1:0]              read_issue_slot,
  input logic                                        link_valid,
  input logic          [   ISLOT_W-1:0]              link_from,
  input logic          [   ISLOT_W-1:0]              link_to,
  input logic                                        release_valid,
  input logic          [   ISLOT_W-1:0]              release_slot,
  input logic                                        discard_valid,
  input logic          [   ISLOT_W-1:0]              discard_slot,
  input logic          [     ISLOT_W:0]              free_count,
  input logic                                        service_valid,
  input logic                                        service_ready,
  input logic                                        done_valid,
  input logic                                        cells_valid,
  input logic                                        cells_ready,
  input ingress_cell_t                               cells_info,
  input logic                                        packet_valid,
  input logic          [CELL_INDEX_W:0]              packet_cells,
  input logic          [   ISLOT_W-1:0]              packet_tail,
  input logic                                        append_valid,
  input logic          [  ICOUNT_W-1:0]              voq_occupancy,
  input logic                                        discard_push,
  input logic                                        discard_push_ready,
  input logic                                        discard_busy,
  input logic                                        discard_last,
  input logic          [ NUM_CLASSES-1:0]            lossless,
  input logic          [     PAUSE_W-1:0]            pause_out,
  input logic                                        refused_voq,
  input logic                                        refused_class,
  input logic                                        refused_headroom,
  input logic          [     CLASS_W-1:0]            refused_tclass,
  input logic          [     CLASS_W-1:0]            dropped_tclass,
  input logic                                        dropped_late,
  input logic                                        packet_early_refusal,
  input logic                                        packet_kept,
  input logic          [CELL_INDEX_W:0]              packet_counted,
  input logic          [     PAUSE_W-1:0][ICOUNT_W-1:0] flow_held,
  input logic                                        refused_flush,
  input logic                                        flush_drop,
  input logic          [  ICOUNT_W-1:0]              flushed_owed
);

  logic             allocated       [ING_SLOTS];
  logic [ISLOT_W:0] allocated_count;
  logic [     31:0] outstanding;
  logic [      1:0] allocate;

  assign allocate = free_valid & free_pop;

  // Track slot ownership, one bit per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ING_SLOTS; slot++) allocated[slot] <= 1'b0;
      allocated_count <= '0;
    end else begin
      if (allocate[0]) allocated[free_slot[0]] <= 1'b1;
      if (allocate[1]) allocated[free_slot[1]] <= 1'b1;
      if (release_valid) allocated[release_slot] <= 1'b0;
      if (discard_valid) allocated[discard_slot] <= 1'b0;
      allocated_count <= allocated_count + (ISLOT_W + 1)'(allocate[0]) + (ISLOT_W + 1)'(allocate[1])
                         - (ISLOT_W + 1)'(release_valid) - (ISLOT_W + 1)'(discard_valid);
    end
  end

  // Allocate only free slots and free only allocated ones
  for (genvar index = 0; index < 2; index++) begin : g_offer
    a_allocate_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        allocate[index] |-> !allocated[free_slot[index]]);

    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) free_pop[index] |-> free_valid[index]);

    // Offers stay out of the sub-bank read in the next cycle
    a_offer_not_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && read_issue && $past(free_valid[index]) |->
        subbank_of($past(free_slot[index])) != subbank_of(read_issue_slot));
  end

  a_offers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[1] |-> free_valid[0] && (subbank_of(free_slot[0]) != subbank_of(free_slot[1])));

  // Whole-cell writes never meet the read or each other in one row
  a_cell_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_write && read_issue |-> subbank_of(cell_slot) != subbank_of(read_issue_slot));

  a_tail_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_write |-> cell_write && (subbank_of(tail_slot) != subbank_of(cell_slot)) &&
                     !(read_issue && (subbank_of(tail_slot) == subbank_of(read_issue_slot))));

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> allocated[release_slot]);

  a_discard_owned :
  assert property (@(posedge clk) disable iff (!rst_n) discard_valid |-> allocated[discard_slot]);

  a_two_frees_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && discard_valid |-> release_slot != discard_slot);

  // Every slot is either free or owned
  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> free_count + allocated_count == (ISLOT_W + 1)'(ING_SLOTS));

  // Write and link only owned slots
  a_cell_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cell_write |-> allocated[cell_slot]);

  a_tail_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) tail_write |-> allocated[tail_slot]);

  a_link_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> allocated[link_from] && allocated[link_to]);

  // Exactly one report per accepted request
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + 32'(service_valid && service_ready) - 32'(done_valid);
  end

  a_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> outstanding != '0);

  a_no_request_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !service_ready);

  // Cell length within the cell
  a_cell_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      cells_valid |-> (cells_info.length != '0) && (cells_info.length <= CELL_LEN_W'(SLOT_BYTES)));

  // Packet ends name an owned tail
  a_tail_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid && (packet_cells != '0) |-> allocated[packet_tail]);

  // Queue occupancy within the buffer
  a_voq_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> (voq_occupancy != '0) && (voq_occupancy <= ICOUNT_W'(ING_SLOTS)));

  // Dropped-chain queue never overflows
  a_discard_room :
  assert property (@(posedge clk) disable iff (!rst_n) discard_push |-> discard_push_ready);

  a_discard_last_busy :
  assert property (@(posedge clk) disable iff (!rst_n) discard_last |-> discard_busy);

  // One refusal reason, never a limit for a lossless class, never with a host drop
  a_one_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({refused_voq, refused_class, refused_headroom}));

  a_lossless_not_limited :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(refused_voq && lossless[refused_tclass]) && !(refused_class && lossless[dropped_tclass]));

  a_headroom_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) refused_headroom |-> lossless[dropped_tclass]);

  a_refusal_not_with_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(dropped_late && refused_voq));

  // A packet refused at its first beat took no slot
  a_early_refusal_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid && packet_early_refusal |-> (packet_cells == '0));

  // Pause counts a kept packet with exactly its cells, and no count wraps
  a_counted_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid && packet_kept |-> (packet_counted == packet_cells));

  for (genvar flow = 0; flow < PAUSE_W; flow++) begin : g_held
    a_held_in_buffer :
    assert property (@(posedge clk) disable iff (!rst_n) flow_held[flow] <= ICOUNT_W'(ING_SLOTS));
  end

  // Pause only for lossless classes
  for (genvar flow = 0; flow < PAUSE_W; flow++) begin : g_pause
    a_pause_lossless :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && pause_out[flow] |-> $past(lossless[flow%NUM_CLASSES]));
  end

  // Flush events owed never wrap and stay within the slot count
  a_flushed_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused_flush && flush_drop |-> flushed_owed != '1);

  a_flushed_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(flushed_owed) <= ING_SLOTS);

  // Cells held until taken
  bvx_handshake_checker #(
      .WIDTH($bits(ingress_cell_t))
  ) u_cells_handshake (
      .clk(clk),
      .rst_n(rst_n),
      .valid(cells_valid),
      .ready(cells_ready),
      .payload(cells_info)
  );

endmodule

bind bvx_ibm bvx_ibm_checker u_ibm_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .free_valid(host.free_valid),
    .free_slot(host.free_slot),
    .free_pop(host.free_pop),
    .cell_write(host.cell_write),
    .cell_slot(host.cell_slot),
    .tail_write(host.tail_write),
    .tail_slot(host.tail_slot),
    .read_issue(read_issue),
    .read_issue_slot(read_issue_slot),
    .link_valid(host.link_valid),
    .link_from(host.link_from),
    .link_to(host.link_to),
    .release_valid(release_valid),
    .release_slot(release_slot),
    .discard_valid(discard_valid),
    .discard_slot(discard_slot),
    .free_count(free_count),
    .service_valid(service.valid),
    .service_ready(service.ready),
    .done_valid(service_done.valid),
    .cells_valid(cells.valid),
    .cells_ready(cells.ready),
    .cells_info(cells.info),
    .packet_valid(host.packet_valid),
    .packet_cells(host.packet.cells),
    .packet_tail(host.packet.tail),
    .append_valid(append.valid),
    .voq_occupancy(voq_occupancy),
    .discard_push(u_discard.drop_valid && (u_discard.drop_cells != '0)),
    .discard_push_ready(u_discard.push_ready),
    .discard_busy(u_discard.busy),
    .discard_last(u_discard.chain_last),
    .lossless(cfg.lossless),
    .pause_out(pause_out),
    .refused_voq(refused_voq),
    .refused_class(refused_class_late),
    .refused_headroom(refused_headroom_late),
    .refused_tclass(u_enqueue.stage_info.tclass),
    .dropped_tclass(dropped_class),
    .dropped_late(dropped_late),
    .packet_early_refusal(host.packet_over_class || host.packet_over_headroom),
    .packet_kept(!dropped),
    .packet_counted(host.packet_counted),
    .flow_held(flow_held),
    .refused_flush(refused_flush),
    .flush_drop(flush_drop),
    .flushed_owed(flushed_owed)
);

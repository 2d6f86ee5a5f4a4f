// Ingress buffer manager checker

module bvx_ibm_checker
  import bvx_pkg::*;
(
  input logic                                        clk,
  input logic                                        rst_n,
  input logic                                        init_done,
  input logic                                        free_valid,
  input logic          [   ISLOT_W-1:0]              free_slot,
  input logic                                        free_pop,
  input logic          [ NUM_BANKS-1:0]              bank_write,
  input logic          [ NUM_BANKS-1:0][ISLOT_W-1:0] bank_slot,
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
  input logic                                        prefetch_push,
  input logic                                        prefetch_ready,
  input logic                                        discard_push,
  input logic                                        discard_push_ready,
  input logic                                        discard_busy,
  input logic                                        discard_last
);

  logic             allocated       [ING_SLOTS];
  logic [ISLOT_W:0] allocated_count;
  logic [     31:0] outstanding;
  logic             allocate;

  assign allocate = free_valid && free_pop;

  // Track slot ownership, one bit per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ING_SLOTS; slot++) allocated[slot] <= 1'b0;
      allocated_count <= '0;
    end else begin
      if (allocate) allocated[free_slot] <= 1'b1;
      if (release_valid) allocated[release_slot] <= 1'b0;
      if (discard_valid) allocated[discard_slot] <= 1'b0;
      allocated_count <= allocated_count + (ISLOT_W + 1)'(allocate) - (ISLOT_W + 1)'(release_valid)
                         - (ISLOT_W + 1)'(discard_valid);
    end
  end

  // Allocate only free slots and free only allocated ones
  a_allocate_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> !allocated[free_slot]);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> free_valid);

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
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_write[bank] |-> allocated[bank_slot[bank]] || (allocate && (free_slot == bank_slot[bank])));
  end

  a_link_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> (allocated[link_from] && (allocated[link_to] || (allocate && (free_slot == link_to)))));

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
      packet_valid && (packet_cells != '0) |->
      allocated[packet_tail] || (allocate && (free_slot == packet_tail)));

  // Queue occupancy within the buffer
  a_voq_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> (voq_occupancy != '0) && (voq_occupancy <= ICOUNT_W'(ING_SLOTS)));

  // Free list prefetch and dropped-chain queue never overflow
  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_push |-> prefetch_ready);

  a_discard_room :
  assert property (@(posedge clk) disable iff (!rst_n) discard_push |-> discard_push_ready);

  a_discard_last_busy :
  assert property (@(posedge clk) disable iff (!rst_n) discard_last |-> discard_busy);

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
    .bank_write(host.bank_write),
    .bank_slot(host.bank_slot),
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
    .prefetch_push(u_freelist.fetched),
    .prefetch_ready(u_freelist.prefetch_ready),
    .discard_push(u_discard.drop_valid && (u_discard.drop_cells != '0)),
    .discard_push_ready(u_discard.push_ready),
    .discard_busy(u_discard.busy),
    .discard_last(u_discard.chain_last)
);

// Output queue checker

module bvx_eoq_checker
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input logic                           clk,
  input logic                           rst_n,
  input logic                           run,
  input logic                           admit,
  input logic         [    ESLOT_W-1:0] admit_slot,
  input logic                           release_valid,
  input logic         [    ESLOT_W-1:0] release_slot,
  input logic         [   ECOUNT_W-1:0] total_slots,
  input logic         [  NUM_LINKS-1:0] link_valid,
  input logic         [  NUM_LINKS-1:0] link_ready,
  input logic                           cell_valid,
  input logic                           cell_ready,
  input egress_cell_t                   cell_info,
  input logic                           enqueue,
  input logic         [    ESLOT_W-1:0] enqueue_head,
  input logic         [    ESLOT_W-1:0] enqueue_tail,
  input logic         [ CELL_INDEX_W:0] enqueue_cells,
  input logic         [  PKT_LEN_W-1:0] enqueue_bytes,
  input cell_size_e                     cell_size,
  input logic                           chain_valid,
  input logic                           chain_ready,
  input logic         [    ESLOT_W-1:0] chain_head,
  input logic         [ CELL_INDEX_W:0] chain_cells,
  input logic                           pop,
  input logic         [   EQUEUE_W-1:0] pop_queue,
  input logic         [NUM_EQUEUES-1:0] nonempty,
  input logic                           popped_valid,
  input logic         [ CELL_INDEX_W:0] popped_cells,
  input logic                           cell_write,
  input logic         [    ESLOT_W-1:0] cell_slot,
  input logic                           chain_link_valid,
  input logic         [    ESLOT_W-1:0] chain_link_from,
  input logic                           second_read,
  input logic         [    ESLOT_W-1:0] second_slot,
  input logic                           host_free_valid,
  input logic         [    ESLOT_W-1:0] host_free_slot,
  input logic         [ REFCOUNT_W-1:0] host_free_fanout,
  input logic                           return_valid,
  input logic         [   EQUEUE_W-1:0] return_queue,
  input logic         [    ESLOT_W-1:0] return_slot
);

  logic [EGR_SLOTS-1:0] allocated;
  logic [ ECOUNT_W-1:0] allocated_count;
  logic [REFCOUNT_W-1:0] reads_done[EGR_SLOTS];
  logic [REFCOUNT_W-1:0] reads_due[EGR_SLOTS];
  logic [POP_LATENCY-1:0] pop_flight;
  logic [EQUEUE_W-1:0] pop_flight_queue[POP_LATENCY];
  logic return_meets_pop;
  logic [EGR_SLOTS-1:0] next_written;
  logic link_registered;
  logic [ESLOT_W-1:0] link_registered_from;
  logic [1:0] second_written;

  // Shadow of reads reported per slot since its allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_done <= '{default: '0};
      reads_due  <= '{default: '0};
    end else begin
      if (host_free_valid) begin
        reads_done[host_free_slot] <= reads_done[host_free_slot] + 1'b1;
        reads_due[host_free_slot]  <= host_free_fanout;
      end
      if (release_valid) reads_done[release_slot] <= '0;
    end
  end

  // Every reader reports a slot once, all with the same reader count
  a_reads_within_fanout :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_free_valid |-> (host_free_fanout != '0) && (reads_done[host_free_slot] < host_free_fanout));

  a_same_fanout :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_free_valid && (reads_done[host_free_slot] != '0) |-> host_free_fanout == reads_due[host_free_slot]);

  // A slot is freed once, after its last reader or, never read, by the walker
  a_freed_after_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> (reads_done[release_slot] == '0) || (reads_done[release_slot] == reads_due[release_slot]));

  a_no_read_after_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_free_valid && release_valid |-> host_free_slot != release_slot);

  // Shadow of allocated slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated       <= '0;
      allocated_count <= '0;
    end else begin
      if (admit) allocated[admit_slot] <= 1'b1;
      if (release_valid) allocated[release_slot] <= 1'b0;
      allocated_count <= allocated_count + ECOUNT_W'(admit) - ECOUNT_W'(release_valid);
    end
  end

  // Every slot is allocated and released exactly once
  a_allocate_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !allocated[admit_slot]);

  a_release_allocated_slot :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> allocated[release_slot]);

  a_allocate_not_released :
  assert property (@(posedge clk) disable iff (!rst_n) admit && release_valid |-> admit_slot != release_slot);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) total_slots == allocated_count);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) total_slots <= ECOUNT_W'(EGR_SLOTS));

  // References dropped only on allocated slots
  a_host_free_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) host_free_valid |-> allocated[host_free_slot]);

  a_chain_head_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) chain_valid && chain_ready |-> allocated[chain_head]);

  a_chain_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) chain_valid |-> chain_cells != '0);

  a_enqueue_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      enqueue |-> allocated[enqueue_head] && allocated[enqueue_tail] && (enqueue_cells != '0));

  // Cell count matches the byte count, since the host side reads by bytes
  a_enqueue_cells_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      enqueue |-> (enqueue_bytes != '0) && (32'(enqueue_cells) * 32'(cell_bytes(
      cell_size
  )) >= 32'(enqueue_bytes)) && ((32'(enqueue_cells) - 1) * 32'(cell_bytes(
      cell_size
  )) < 32'(enqueue_bytes)));

  // Admission only while running and only from offering links
  a_admit_running :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> run);

  a_link_ready_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (link_ready & ~link_valid) == '0);

  a_one_link_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(link_ready));

  // Pops only from queues that hold a packet, answered after the pop latency
  always_ff @(posedge clk) begin
    if (!rst_n) pop_flight <= '0;
    else pop_flight <= {pop_flight[POP_LATENCY-2:0], pop};
  end

  always_ff @(posedge clk) begin
    pop_flight_queue[0] <= pop_queue;
    for (int stage = 1; stage < POP_LATENCY; stage++) pop_flight_queue[stage] <= pop_flight_queue[stage-1];
  end

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> nonempty[pop_queue]);

  a_pop_answered :
  assert property (@(posedge clk) disable iff (!rst_n) pop_flight[POP_LATENCY-1] |-> popped_valid);

  a_no_unasked_packet :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_flight[POP_LATENCY-1] |-> !popped_valid);

  // Shadow of successor links written since each slot was last filled, a cycle after the link as the table
  always_ff @(posedge clk) begin
    if (!rst_n) link_registered <= 1'b0;
    else link_registered <= chain_link_valid;
  end

  always_ff @(posedge clk) begin
    link_registered_from <= chain_link_from;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_written <= '0;
    end else begin
      if (cell_write) next_written[cell_slot] <= 1'b0;
      if (link_registered) next_written[link_registered_from] <= 1'b1;
    end
  end

  // Carry the state of the second-cell read to the answer, which uses it only for packets of several cells
  always_ff @(posedge clk) begin
    if (!rst_n) second_written <= '0;
    else second_written <= {second_written[0], second_read && next_written[second_slot]};
  end

  a_second_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      popped_valid && (popped_cells > (CELL_INDEX_W + 1)'(1)) |-> second_written[1]);

  // A hand-back waits until every pop of its queue has its new list head
  always_comb begin
    return_meets_pop = 1'b0;
    for (int stage = 0; stage < POP_LATENCY; stage++) begin
      if (pop_flight[stage] && (pop_flight_queue[stage] == return_queue)) return_meets_pop = 1'b1;
    end
  end

  a_return_after_pops :
  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> !return_meets_pop);

  // Hand-backs never meet an enqueue and return allocated packets
  a_return_alone :
  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> !enqueue);

  a_return_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> allocated[return_slot]);

  // Cell handshake toward reorder
  bvx_handshake_checker #(
    .WIDTH($bits(egress_cell_t))
  ) u_cell_handshake (
    .clk(clk),
    .rst_n(rst_n),
    .valid(cell_valid),
    .ready(cell_ready),
    .payload(cell_info)
  );

endmodule

bind bvx_eoq bvx_eoq_checker u_eoq_checker (
  .clk(clk),
  .rst_n(rst_n),
  .run(cfg.run),
  .admit(admit),
  .admit_slot(free_slot),
  .release_valid(release_valid),
  .release_slot(release_slot),
  .total_slots(status.total_slots),
  .link_valid(link_valid),
  .link_ready(link_grant & {NUM_LINKS{admit}}),
  .cell_valid(cell_valid),
  .cell_ready(cells.ready),
  .cell_info(cell_info),
  .enqueue(enqueue),
  .enqueue_head(enqueue_packet.head),
  .enqueue_tail(enqueue_packet.tail),
  .enqueue_cells(enqueue_packet.cells),
  .enqueue_bytes(enqueue_packet.bytes),
  .cell_size(cfg.cell_size),
  .chain_valid(chain_valid),
  .chain_ready(chain_ready),
  .chain_head(chain_head),
  .chain_cells(chain_cells),
  .pop(host.pop_valid),
  .pop_queue(host.pop_queue),
  .nonempty(host.nonempty),
  .popped_valid(host.packet_valid),
  .popped_cells(host.packet.cells),
  .cell_write(write_valid),
  .cell_slot(write_slot),
  .chain_link_valid(packets.link_valid),
  .chain_link_from(packets.link_from),
  .second_read(second_read),
  .second_slot(second_slot),
  .host_free_valid(host.free_valid),
  .host_free_slot(host.free_slot),
  .host_free_fanout(host.free_fanout),
  .return_valid(host.return_valid),
  .return_queue(host.return_queue),
  .return_slot(host.return_slot)
);

// Queue service engine checker

module bvx_ibm_dequeue_checker
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
#(
  parameter int unsigned PENDING = 3,
  parameter int unsigned OUT_DEPTH = 4,
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 read_valid,
  input logic [   IQUEUE_W-1:0]               read_queue,
  input logic [    PENDING-1:0]               pending_valid,
  input logic [    PENDING-1:0][IQUEUE_W-1:0] pending_queue,
  input logic                                 act_valid,
  input logic [   IQUEUE_W-1:0]               act_queue,
  input logic [   QCOUNT_W-1:0]               act_enqueued,
  input logic [   QCOUNT_W-1:0]               act_dequeued,
  input logic                                 wb_valid,
  input logic [   IQUEUE_W-1:0]               wb_queue,
  input logic [OUT_COUNT_W-1:0]               out_count,
  input logic                                 do_start,
  input logic                                 do_cell,
  input logic                                 chain_busy,
  input logic [    CELLS_W-1:0]               next_cells,
  input logic [  PKT_LEN_W-1:0]               next_bytes
);

  // One service per queue in the engine
  for (genvar index = 0; index < PENDING; index++) begin : g_pending
    a_pending_not_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_valid[index] && act_valid |-> pending_queue[index] != act_queue);

    a_pending_not_written_back :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_valid[index] && wb_valid |-> pending_queue[index] != wb_queue);

    a_pending_not_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_valid[index] && read_valid |-> pending_queue[index] != read_queue);

    for (genvar other = index + 1; other < PENDING; other++) begin : g_other
      a_pending_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          pending_valid[index] && pending_valid[other] |-> pending_queue[index] != pending_queue[other]);
    end
  end

  a_active_not_written_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_valid && wb_valid |-> act_queue != wb_queue);

  // Waiting services stay packed at the front
  a_pending_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((pending_valid + 1'b1) & pending_valid) == '0);

  // Dequeued never passes enqueued
  a_dequeue_behind_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_valid |-> (act_enqueued - act_dequeued) <= QCOUNT_W'(ING_SLOTS));

  // A started packet has a descriptor and the chain is free
  a_start_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_start |-> (next_cells != '0) && (next_bytes >= PKT_LEN_W'(MIN_PACKET)) && !chain_busy);

  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(do_start && do_cell));

  // Output queue within depth
  a_output_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= OUT_COUNT_W'(OUT_DEPTH));

endmodule

bind bvx_ibm_dequeue bvx_ibm_dequeue_checker #(
    .PENDING  (PENDING),
    .OUT_DEPTH(OUT_DEPTH)
) u_dequeue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read_valid(read_valid),
    .read_queue(read_queue),
    .pending_valid(pending_valid),
    .pending_queue({pending[2].queue_id, pending[1].queue_id, pending[0].queue_id}),
    .act_valid(act_valid),
    .act_queue(act.queue_id),
    .act_enqueued(act.enqueued),
    .act_dequeued(act.head.totals.packets),
    .wb_valid(wb_valid),
    .wb_queue(wb_queue),
    .out_count(out_count),
    .do_start(do_start),
    .do_cell(do_cell),
    .chain_busy(chain_busy),
    .next_cells(next_info.cells),
    .next_bytes(next_info.bytes)
);

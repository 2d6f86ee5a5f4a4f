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
  input logic [    PENDING-1:0]               pending_valid,
  input logic                                 act_valid,
  input logic [   QCOUNT_W-1:0]               act_enqueued,
  input logic [   QCOUNT_W-1:0]               act_dequeued,
  input logic                                 follow_on,
  input dequeue_totals_t                      act_totals,
  input dequeue_totals_t                      act_next_totals,
  input logic                                 topup_act,
  input logic [    PENDING-1:0]               topup_pending,
  input logic                                 topup_loaded,
  input logic                                 topup_fetch,
  input logic                                 out_valid,
  input logic                                 out_has_cell,
  input logic                                 out_has_slot,
  input logic [OUT_COUNT_W-1:0]               out_count,
  input logic                                 do_start,
  input logic                                 do_cell,
  input logic                                 chain_busy,
  input logic [    CELLS_W-1:0]               next_cells,
  input logic [  PKT_LEN_W-1:0]               next_bytes
);

  // A service that follows its own queue starts from the state the last one left
  a_follow_on_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_on |=> (act_valid && (act_totals == $past(act_next_totals))));

  // Every cell in the output queue still owns its slot
  a_cell_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_has_cell |-> out_has_slot);

  // A top-up lands in at most one service
  a_topup_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({topup_act, topup_pending, topup_loaded, topup_fetch}));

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
    .pending_valid(pending_valid),
    .act_valid(act_valid),
    .act_enqueued(act.enqueued),
    .act_dequeued(act.head.totals.packets),
    .follow_on(follow_on),
    .act_totals(act.head.totals),
    .act_next_totals(act_next.head.totals),
    .topup_act(topup_act),
    .topup_pending(topup_pending),
    .topup_loaded(topup_loaded),
    .topup_fetch(topup_fetch),
    .out_valid(out_count != '0),
    .out_has_cell(out_head.has_cell),
    .out_has_slot(out_head.has_slot),
    .out_count(out_count),
    .do_start(do_start),
    .do_cell(do_cell),
    .chain_busy(chain_busy),
    .next_cells(next_info.cells),
    .next_bytes(next_info.bytes)
);

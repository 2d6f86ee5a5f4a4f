// Free list checker

module bvx_eoq_free_list_checker
  import bvx_pkg::*;
#(
  parameter int unsigned PREFETCH_DEPTH = 4
) (
  input logic                clk,
  input logic                rst_n,
  input logic                init_active,
  input logic                push,
  input logic                pop,
  input logic                head_valid,
  input logic [ECOUNT_W-1:0] stored,
  input logic [         2:0] prefetch_count,
  input logic                read_pending
);

  // Frees only after initialization
  a_no_push_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !push);

  // Allocation only from a valid head
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // Never more free slots than slots
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stored) + 32'(prefetch_count) + 32'(read_pending) <= EGR_SLOTS);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> 32'(stored) + 32'(prefetch_count) + 32'(read_pending) < EGR_SLOTS);

  // Prefetch never overfills
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(prefetch_count) + 32'(read_pending) <= PREFETCH_DEPTH);

endmodule

bind bvx_eoq_free_list bvx_eoq_free_list_checker #(
  .PREFETCH_DEPTH(PREFETCH_DEPTH)
) u_free_list_checker (
  .clk(clk),
  .rst_n(rst_n),
  .init_active(init_active),
  .push(push),
  .pop(pop),
  .head_valid(head_valid),
  .stored(stored),
  .prefetch_count(prefetch_count),
  .read_pending(read_pending)
);

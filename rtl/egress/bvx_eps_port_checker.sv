// Port context checker

module bvx_eps_port_checker
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
#(
  parameter int unsigned SLOT_COUNT_W = 3,
  parameter int unsigned PREFETCH_DEPTH = POP_LATENCY + 2
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      start,
  input logic                      fetch_request,
  input logic                      fetch_grant,
  input logic [               1:0] known_index,
  input logic [  SLOT_COUNT_W-1:0] slot_count,
  input logic [   POP_LATENCY-1:0] pop_flight,
  input logic                      packet_valid,
  input logic [PREFETCH_DEPTH-1:0] waiting_valid,
  input logic                      giveback_grant,
  input logic                      giveback_waiting,
  input logic                      giveback_active,
  input logic                      active,
  input logic                      issue,
  input logic                      last
);

  // A link read addresses a slot that the context still holds, since a freed slot can be refilled and relinked
  a_fetch_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_request && fetch_grant && !start |-> 32'(slot_count) > 32'(known_index));

  // Answer exactly the pops of this context, in the cycle each is due
  a_answer_due :
  assert property (@(posedge clk) disable iff (!rst_n) packet_valid == pop_flight[POP_LATENCY-1]);

  // Keep every answered packet until it starts or is handed back
  a_waiting_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(waiting_valid) == $past($countones(waiting_valid) + 32'(packet_valid) - 32'(start) -
      32'(giveback_grant && giveback_waiting)));

  // Keep a started packet until its last beat leaves or it is handed back
  a_active_kept :
  assert property (@(posedge clk) disable iff (!rst_n) active && !(issue && last) && !giveback_active |=> active);

endmodule

bind bvx_eps_port bvx_eps_port_checker #(
  .SLOT_COUNT_W(SLOT_COUNT_W),
  .PREFETCH_DEPTH(PREFETCH_DEPTH)
) u_port_checker (
  .clk(clk),
  .rst_n(rst_n),
  .start(start),
  .fetch_request(fetch_request),
  .fetch_grant(fetch_grant),
  .known_index(known_index),
  .slot_count(slot_count),
  .pop_flight(pop_flight),
  .packet_valid(packet_valid),
  .waiting_valid(waiting_valid),
  .giveback_grant(giveback_grant),
  .giveback_waiting(giveback_waiting),
  .giveback_active(giveback_active),
  .active(active),
  .issue(issue),
  .last(last)
);

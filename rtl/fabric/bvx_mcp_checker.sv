// Permit unit checker

module bvx_mcp_checker
  import bvx_pkg::*;
#(
  parameter int unsigned HELD_W = 2,
  parameter int unsigned DUE_W = 6
) (
  input logic                                               clk,
  input logic                                               rst_n,
  input logic                                               enable,
  input logic                                               home_here,
  input logic [PERMIT_POOL_W-1:0]                           pool,
  input logic [NUM_CLASSES-1:0][PERMIT_POOL_W-1:0]          pool_free,
  input logic [NUM_CLASSES-1:0][HELD_W-1:0]                 held,
  input logic [NUM_CLASSES-1:0][PERMITS_PER_SOURCE-1:0]     bound_valid,
  input logic [NUM_CLASSES-1:0][DUE_W-1:0]                  free_due,
  input logic                                               give_push,
  input logic                                               give_room,
  input logic                                               done_push,
  input logic                                               done_room,
  input logic                                               done_unmatched,
  input logic                                               unmatched_event,
  input logic                                               bind_valid,
  input logic [CLASS_W-1:0]                                 bind_class,
  input logic                                               out_valid,
  input logic                                               out_ready,
  input peer_message_t                                      out_message
);

  // Pool never above its size
  for (genvar tclass = 0; tclass < NUM_CLASSES; tclass++) begin : g_class
    logic [HELD_W:0] in_use;

    always_comb begin
      in_use = (HELD_W + 1)'(held[tclass]);
      for (int slot = 0; slot < PERMITS_PER_SOURCE; slot++) in_use = in_use + (HELD_W + 1)'(bound_valid[tclass][slot]);
    end

    a_pool_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        home_here |-> pool_free[tclass] <= pool);

    // A source never holds more than its share
    a_source_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_use <= (HELD_W + 1)'(PERMITS_PER_SOURCE));

    a_free_due_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_due[tclass] != '1);
  end

  // FIFOs never overflow
  a_give_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      give_push |-> give_room);

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_push |-> done_room);

  // An unknown packet in a done message is counted
  a_unmatched_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_unmatched |=> unmatched_event);

  // The dispatcher binds only while it holds a permit
  a_bind_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_valid && enable |-> held[bind_class] != '0);

  // Output held until taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_message));

endmodule

bind bvx_mcp bvx_mcp_checker #(
    .HELD_W(HELD_W),
    .DUE_W(DUE_W)
) u_mcp_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .home_here(home_here),
    .pool(cfg.mc_permit_pool),
    .pool_free(pool_free),
    .held(held),
    .bound_valid(bound_valid),
    .free_due(free_due),
    .give_push(pick_valid && home_here),
    .give_room(give_room),
    .done_push(done_push),
    .done_room(done_room),
    .done_unmatched(input_done && (done_matched == '0)),
    .unmatched_event(events.unmatched),
    .bind_valid(permit.bind_valid),
    .bind_class(permit.bind_class),
    .out_valid(message_out.valid),
    .out_ready(message_out.ready),
    .out_message(message_out.message)
);

// Slot allocator checker

module bvx_eoq_alloc_checker
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic [NUM_SUBBANKS-1:0] busy,
  input logic                    push,
  input logic [     ESLOT_W-1:0] push_slot,
  input logic                    pop,
  input logic                    head_valid,
  input logic [     ESLOT_W-1:0] head_slot,
  input logic [ MACRO_DEPTH-1:0] free_map   [NUM_SUBBANKS],
  input logic [NUM_SUBBANKS-1:0] ready_valid,
  input logic [       ROW_W-1:0] ready_row  [NUM_SUBBANKS]
);

  logic allocated[EGR_SLOTS];

  // Track slot ownership, one bit per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < EGR_SLOTS; slot++) allocated[slot] <= 1'b0;
    end else begin
      if (push) allocated[push_slot] <= 1'b0;
      if (pop) allocated[head_slot] <= 1'b1;
    end
  end

  // A slot is handed out only while nobody holds it, and freed only while held
  a_pop_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !allocated[head_slot]);

  a_push_owned :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> allocated[push_slot]);

  // Allocation only from a ready slot in a sub-bank that is not read
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_pop_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !busy[subbank_of(head_slot)]);

  // A freed slot is neither free nor ready already
  a_push_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> !free_map[subbank_of(push_slot)][row_of(push_slot)] &&
      !(ready_valid[subbank_of(push_slot)] && (ready_row[subbank_of(push_slot)] == row_of(push_slot))));

  // A ready slot is never also marked free
  for (genvar subbank = 0; subbank < NUM_SUBBANKS; subbank++) begin : g_subbank
    a_ready_not_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        ready_valid[subbank] |-> !free_map[subbank][ready_row[subbank]]);
  end

endmodule

bind bvx_eoq_alloc bvx_eoq_alloc_checker u_alloc_checker (
  .clk(clk),
  .rst_n(rst_n),
  .busy(busy),
  .push(push),
  .push_slot(push_slot),
  .pop(pop),
  .head_valid(head_valid),
  .head_slot(head_slot),
  .free_map(free_map),
  .ready_valid(ready_valid),
  .ready_row(ready_row)
);

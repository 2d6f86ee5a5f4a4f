// Egress slot allocator proof harness

module bvx_formal_eoq_alloc
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic [NUM_SUBBANKS-1:0] busy,
  input logic                    push,
  input logic [     ESLOT_W-1:0] push_slot,
  input logic                    pop,
  input logic [     ESLOT_W-1:0] watch
);

  logic                 init_done;
  logic                 head_valid;
  logic [  ESLOT_W-1:0] head_slot;
  logic                 started = 1'b0;
  logic [  ESLOT_W-1:0] watch_last;
  logic                 held;
  logic                 given;
  logic                 freed;
  logic [SUBBANK_W-1:0] subbank;
  logic [    ROW_W-1:0] row;
  logic [          1:0] places;

  bvx_eoq_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .busy(busy),
      .push(push),
      .push_slot(push_slot),
      .head_valid(head_valid),
      .head_slot(head_slot),
      .pop(pop)
  );

  // Start in reset and watch one slot chosen by the solver
  always_ff @(posedge clk) begin
    started    <= 1'b1;
    watch_last <= watch;
  end

  // Take only an offered slot and free the watched slot only while it is held
  assign given = pop && (head_slot == watch);
  assign freed = push && (push_slot == watch);

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (watch == watch_last);
    assume (!pop || head_valid);
    assume (!freed || held);
  end

  // Follow the watched slot while the user holds it
  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else held <= (held && !freed) || given;
  end

  // Count the places that hold the watched slot
  assign subbank = subbank_of(watch);
  assign row     = row_of(watch);
  assign places  = 2'(held) + 2'(u_alloc.free_map[subbank][row])
                 + 2'(u_alloc.ready_valid[subbank] && (u_alloc.ready_row[subbank] == row));

  always_comb begin
    if (started && rst_n) begin
      // A held slot is never taken again
      assert (!(given && held));

      // Allocation stays out of a busy sub-bank
      assert (!head_valid || !busy[subbank_of(head_slot)]);

      // The slot is in exactly one place, so a free never finds it free already
      assert (places == 2'd1);
    end
  end

  // Reach the watched slot given out again after its free
  logic returned_once;

  always_ff @(posedge clk) begin
    if (!rst_n) returned_once <= 1'b0;
    else if (freed) returned_once <= 1'b1;
  end

  always_comb begin
    if (started && rst_n) cover (returned_once && given);
  end

endmodule

// Ingress slot allocator proof harness

module bvx_formal_ibm_alloc
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
(
  input logic                      clk,
  input logic                      rst_n,
  input logic                      release_valid,
  input logic [       ISLOT_W-1:0] release_slot,
  input logic                      discard_valid,
  input logic [       ISLOT_W-1:0] discard_slot,
  input logic                      exclude_valid,
  input logic [     SUBBANK_W-1:0] exclude_subbank,
  input logic [               1:0] free_pop,
  input logic [       ISLOT_W-1:0] watch
);

  logic [          1:0]              free_valid;
  logic [          1:0][ISLOT_W-1:0] free_slot;
  logic [    ISLOT_W:0]              free_count;
  logic                              started = 1'b0;
  logic [  ISLOT_W-1:0]              watch_last;
  logic                              held;
  logic [          1:0]              given;
  logic                              freed;
  logic [SUBBANK_W-1:0]              subbank;
  logic [    ROW_W-1:0]              row;
  logic [          2:0]              places;

  bvx_ibm_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .discard_valid(discard_valid),
      .discard_slot(discard_slot),
      .exclude_valid(exclude_valid),
      .exclude_subbank(exclude_subbank),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .free_pop(free_pop),
      .free_count(free_count)
  );

  // Start in reset and watch one slot chosen by the solver
  always_ff @(posedge clk) begin
    started    <= 1'b1;
    watch_last <= watch;
  end

  // Take only offered slots and free only the watched slot while it is held, once
  assign given[0] = free_pop[0] && (free_slot[0] == watch);
  assign given[1] = free_pop[1] && (free_slot[1] == watch);
  assign freed    = (release_valid && (release_slot == watch)) || (discard_valid && (discard_slot == watch));

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (watch == watch_last);
    assume (!free_pop[0] || free_valid[0]);
    assume (!free_pop[1] || free_valid[1]);
    assume (!freed || held);
    assume (!(release_valid && discard_valid && (release_slot == watch) && (discard_slot == watch)));
  end

  // Follow the watched slot while the user holds it
  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else held <= (held && !freed) || (given != '0);
  end

  // Count the places that hold the watched slot
  assign subbank = subbank_of(watch);
  assign row     = row_of(watch);
  assign places  = 3'(held) + 3'(u_alloc.free_map[subbank][row])
                 + 3'(u_alloc.head_valid[subbank] && (u_alloc.head_row[subbank] == row))
                 + 3'(u_alloc.returned_valid[0] && (u_alloc.returned_slot[0] == watch))
                 + 3'(u_alloc.returned_valid[1] && (u_alloc.returned_slot[1] == watch));

  always_comb begin
    if (started && rst_n) begin
      // A held slot is never offered or taken again
      assert (!(given[0] && held));
      assert (!(given[1] && held));
      assert (!(given[0] && given[1]));

      // Offers stay out of the sub-bank that the buffer reads next cycle
      assert (!(free_valid[0] && exclude_valid && (subbank_of(free_slot[0]) == exclude_subbank)));
      assert (!(free_valid[1] && exclude_valid && (subbank_of(free_slot[1]) == exclude_subbank)));

      // Two offers in one beat come from two sub-banks
      assert (!free_valid[1] || (free_valid[0] && (subbank_of(free_slot[0]) != subbank_of(free_slot[1]))));

      // The slot is in exactly one place, so a free never finds it free already
      assert (places == 3'd1);
    end
  end

  // Reach two frees in one beat and the watched slot given out again after its free
  logic returned_once;

  always_ff @(posedge clk) begin
    if (!rst_n) returned_once <= 1'b0;
    else if (freed) returned_once <= 1'b1;
  end

  always_comb begin
    if (started && rst_n) begin
      cover (release_valid && discard_valid && freed);
      cover (returned_once && given[1]);
    end
  end

endmodule

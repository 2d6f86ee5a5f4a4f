// Pending queue set with a two-level picker

module bvx_vca_pending
  import bvx_pkg::*;
#(
  parameter int unsigned SETTERS = 3
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic [SETTERS-1:0]               set,
  input  logic [SETTERS-1:0][IQUEUE_W-1:0] set_queue,
  input  logic                             enable,
  output logic                             pick_valid,
  output logic [IQUEUE_W-1:0]              pick_queue
);

  localparam int unsigned GROUP_SIZE = 64;
  localparam int unsigned GROUP_BIT_W = $clog2(GROUP_SIZE);
  localparam int unsigned GROUPS = (NUM_IQUEUES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned PADDED = GROUPS * GROUP_SIZE;

  logic [PADDED-1:0]      pending;

  // Only the index form of each grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUPS-1:0]      group_grant;
  logic [GROUP_SIZE-1:0]  bit_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [PADDED-1:0]      pending_next;
  logic [GROUPS-1:0]      group_busy;
  logic [GROUP_W-1:0]     group_index;
  logic                   group_found;
  logic                   group_valid;
  logic [GROUP_W-1:0]     group_chosen;
  logic [GROUP_SIZE-1:0]  word;
  logic [GROUP_BIT_W-1:0] bit_index;
  logic                   bit_found;

  // Summarize groups
  for (genvar group = 0; group < GROUPS; group++) begin : g_summary
    assign group_busy[group] = |pending[group*GROUP_SIZE+:GROUP_SIZE];
  end

  // Choose a group in rotation
  bvx_rr_arbiter #(
    .N(GROUPS)
  ) u_group_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(group_busy),
    .advance(enable),
    .grant(group_grant),
    .grant_index(group_index),
    .grant_valid(group_found)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid  <= 1'b0;
      group_chosen <= '0;
    end else begin
      group_valid  <= enable && group_found;
      group_chosen <= group_index;
    end
  end

  // Choose a member of the group, which may have emptied since
  assign word = pending[group_chosen*GROUP_SIZE+:GROUP_SIZE];

  bvx_rr_arbiter #(
    .N(GROUP_SIZE)
  ) u_bit_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(word),
    .advance(group_valid),
    .grant(bit_grant),
    .grant_index(bit_index),
    .grant_valid(bit_found)
  );

  assign pick_valid = group_valid && bit_found;
  assign pick_queue = {group_chosen, bit_index};

  // Clear the pick, then add new members
  always_comb begin
    pending_next = pending;
    if (pick_valid) pending_next[pick_queue] = 1'b0;
    for (int setter = 0; setter < SETTERS; setter++) begin
      if (set[setter]) pending_next[set_queue[setter]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pending <= '0;
    else pending <= pending_next;
  end

endmodule

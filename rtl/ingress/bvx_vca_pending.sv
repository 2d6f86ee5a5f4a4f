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

  // The one-hot form of each grant is encoded here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUP_W-1:0]     group_arbiter_index;
  logic [GROUP_BIT_W-1:0] bit_arbiter_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GROUPS-1:0]      group_grant;
  logic [GROUP_SIZE-1:0]  bit_grant;

  logic [PADDED-1:0]      pending_next;
  logic [GROUPS-1:0]      group_busy;
  logic [GROUPS-1:0]      group_selected;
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
    .grant_index(group_arbiter_index),
    .grant_valid(group_found)
  );

  // Encode each one-hot grant as an OR of its bits. The index of the arbiter is a priority
  // chain, because it cannot assume a single grant bit.
  function automatic logic [GROUP_BIT_W-1:0] bit_position(logic [GROUP_SIZE-1:0] one_hot);
    bit_position = '0;
    for (int index = 0; index < GROUP_SIZE; index++) begin
      bit_position |= one_hot[index] ? GROUP_BIT_W'(index) : '0;
    end
  endfunction

  function automatic logic [GROUP_W-1:0] group_position(logic [GROUPS-1:0] one_hot);
    group_position = '0;
    for (int index = 0; index < GROUPS; index++) begin
      group_position |= one_hot[index] ? GROUP_W'(index) : '0;
    end
  endfunction

  assign group_index = group_position(group_grant);
  assign bit_index   = bit_position(bit_grant);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid    <= 1'b0;
      group_chosen   <= '0;
      group_selected <= '0;
    end else begin
      group_valid    <= enable && group_found;
      group_chosen   <= group_index;
      group_selected <= group_grant;
    end
  end

  // Choose a member of the group, which may have emptied since
  always_comb begin
    word = '0;
    for (int group = 0; group < GROUPS; group++) begin
      word |= group_selected[group] ? pending[group*GROUP_SIZE+:GROUP_SIZE] : '0;
    end
  end

  bvx_rr_arbiter #(
    .N(GROUP_SIZE)
  ) u_bit_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(word),
    .advance(group_valid),
    .grant(bit_grant),
    .grant_index(bit_arbiter_index),
    .grant_valid(bit_found)
  );

  assign pick_valid = group_valid && bit_found;
  assign pick_queue = {group_chosen, bit_index};

  // Clear the pick straight from the one-hot grants, then add new members
  always_comb begin
    pending_next = pending;
    for (int group = 0; group < GROUPS; group++) begin
      if (pick_valid && group_selected[group]) begin
        pending_next[group*GROUP_SIZE+:GROUP_SIZE] = pending[group*GROUP_SIZE+:GROUP_SIZE] & ~bit_grant;
      end
    end
    for (int setter = 0; setter < SETTERS; setter++) begin
      if (set[setter]) pending_next[set_queue[setter]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pending <= '0;
    else pending <= pending_next;
  end

endmodule

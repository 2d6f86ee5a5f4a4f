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
  localparam int unsigned GROUP_LEAVES = 2 ** GROUP_W;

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

  // Encode each one-hot grant with a balanced OR tree per index bit, kept as a heap of nodes.
  // A loop that ORs into one variable is mapped as a chain, which this flow does not rebalance.
  for (genvar position = 0; position < GROUP_BIT_W; position++) begin : g_bit_encode
    logic [2*GROUP_SIZE-2:0] node;

    for (genvar index = 0; index < GROUP_SIZE; index++) begin : g_leaf
      assign node[GROUP_SIZE-1+index] = bit_grant[index] && (((index >> position) & 1) != 0);
    end

    for (genvar index = 0; index < GROUP_SIZE - 1; index++) begin : g_node
      assign node[index] = node[2*index+1] || node[2*index+2];
    end

    assign bit_index[position] = node[0];
  end

  for (genvar position = 0; position < GROUP_W; position++) begin : g_group_encode
    logic [2*GROUP_LEAVES-2:0] node;

    for (genvar index = 0; index < GROUP_LEAVES; index++) begin : g_leaf
      if (index < GROUPS) begin : g_used
        assign node[GROUP_LEAVES-1+index] = group_grant[index] && (((index >> position) & 1) != 0);
      end else begin : g_unused
        assign node[GROUP_LEAVES-1+index] = 1'b0;
      end
    end

    for (genvar index = 0; index < GROUP_LEAVES - 1; index++) begin : g_node
      assign node[index] = node[2*index+1] || node[2*index+2];
    end

    assign group_index[position] = node[0];
  end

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

  // Choose a member of the group, which may have emptied since. Each word bit is its own
  // balanced OR tree over the groups.
  for (genvar position = 0; position < GROUP_SIZE; position++) begin : g_word
    logic [2*GROUP_LEAVES-2:0] node;

    for (genvar group = 0; group < GROUP_LEAVES; group++) begin : g_leaf
      if (group < GROUPS) begin : g_used
        assign node[GROUP_LEAVES-1+group] = group_selected[group] && pending[group*GROUP_SIZE+position];
      end else begin : g_unused
        assign node[GROUP_LEAVES-1+group] = 1'b0;
      end
    end

    for (genvar index = 0; index < GROUP_LEAVES - 1; index++) begin : g_node
      assign node[index] = node[2*index+1] || node[2*index+2];
    end

    assign word[position] = node[0];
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

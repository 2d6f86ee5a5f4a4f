// Skipped sequence number report

module bvx_ero_skip
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 add_valid,
    input  logic [ADAPTER_W-1:0] add_context,
    input  logic [ WINDOW_W-1:0] add_count,
    input  logic                 move_valid,
    input  logic [ADAPTER_W-1:0] move_context,
    input  logic [    SEQ_W-1:0] move_count,
    output logic                 skip_valid,
    output logic [ADAPTER_W-1:0] skip_context
);

  localparam int unsigned GROUPS = NUM_ADAPTERS / 16;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned PENDING_W = 16;

  logic [NUM_ADAPTERS-1:0][PENDING_W-1:0] pending;
  logic [NUM_ADAPTERS-1:0][PENDING_W-1:0] pending_next;
  logic [NUM_ADAPTERS-1:0]                nonzero;
  logic [      GROUPS-1:0]                group_valid;
  logic [             3:0]                group_index  [GROUPS];
  logic [            15:0]                group_mask   [GROUPS];
  logic [      GROUPS-1:0]                candidate;
  logic [      GROUPS-1:0]                top_mask;
  logic [     GROUP_W-1:0]                pick_group;
  logic                                   add_last_valid;
  logic [   ADAPTER_W-1:0]                add_last_context;
  logic [    WINDOW_W-1:0]                add_last_count;
  logic                                   move_last_valid;
  logic [   ADAPTER_W-1:0]                move_last_context;
  logic [       SEQ_W-1:0]                move_last_count;

  // Fewer than 16 groups leave the top index bit unused
  // verilator lint_off UNUSEDSIGNAL
  logic [             4:0]                top_choice;
  // verilator lint_on UNUSEDSIGNAL

  // Pick one source with numbers pending per group, registered
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [4:0] choice;

    assign choice = round_robin(nonzero[16*g+:16], group_mask[g]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_valid[g] <= 1'b0;
        group_index[g] <= '0;
        group_mask[g]  <= '1;
      end else begin
        group_valid[g] <= choice[4];
        group_index[g] <= choice[3:0];
        if (skip_valid && skip_context[ADAPTER_W-1:4] == GROUP_W'(g)) begin
          group_mask[g] <= ~((16'd2 << skip_context[3:0]) - 1'b1);
        end
      end
    end

    assign candidate[g] = group_valid[g] && nonzero[{GROUP_W'(g), group_index[g]}];
  end

  // Report one number per cycle
  assign top_choice   = round_robin(16'(candidate), 16'(top_mask));
  assign pick_group   = top_choice[GROUP_W-1:0];
  assign skip_valid   = top_choice[4];
  assign skip_context = {pick_group, group_index[pick_group]};

  always_ff @(posedge clk) begin
    if (!rst_n) top_mask <= '1;
    else if (skip_valid) top_mask <= ~((GROUPS'(2) << pick_group) - 1'b1);
  end

  // Register the added numbers, which come late in the cycle, so they reach the count a cycle
  // later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_last_valid  <= 1'b0;
      move_last_valid <= 1'b0;
    end else begin
      add_last_valid  <= add_valid;
      move_last_valid <= move_valid;
    end
  end

  always_ff @(posedge clk) begin
    add_last_context  <= add_context;
    add_last_count    <= add_count;
    move_last_context <= move_context;
    move_last_count   <= move_count;
  end

  // Count pending numbers per source. Both outcomes of the report are summed from flops, and
  // the report only chooses between them.
  for (genvar c = 0; c < NUM_ADAPTERS; c++) begin : g_count
    logic [PENDING_W-1:0] added;
    logic [PENDING_W-1:0] kept;
    logic [PENDING_W-1:0] reported;

    assign added = ((add_last_valid && add_last_context == ADAPTER_W'(c))
                    ? PENDING_W'(add_last_count) : '0)
                   + ((move_last_valid && move_last_context == ADAPTER_W'(c))
                      ? move_last_count : '0);
    assign kept = pending[c] + added;
    assign reported = pending[c] + added - 1'b1;
    assign pending_next[c] = (skip_valid && skip_context == ADAPTER_W'(c)) ? reported : kept;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pending <= '0;
    else pending <= pending_next;
  end

  for (genvar c = 0; c < NUM_ADAPTERS; c++) begin : g_nonzero
    assign nonzero[c] = pending[c] != '0;
  end

endmodule

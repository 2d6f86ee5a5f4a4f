// Egress slot allocator

module bvx_eoq_alloc
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  output logic                    init_done,
  input  logic [NUM_SUBBANKS-1:0] busy,
  input  logic                    push,
  input  logic [     ESLOT_W-1:0] push_slot,
  output logic                    head_valid,
  output logic [     ESLOT_W-1:0] head_slot,
  input  logic                    pop
);

  localparam int unsigned GROUP_ROWS = 16;
  localparam int unsigned GROUPS = MACRO_DEPTH / GROUP_ROWS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  logic [ MACRO_DEPTH-1:0] free_map   [NUM_SUBBANKS];
  logic [NUM_SUBBANKS-1:0] ready_valid;
  logic [       ROW_W-1:0] ready_row  [NUM_SUBBANKS];
  logic [NUM_SUBBANKS-1:0] eligible;
  logic [   SUBBANK_W-1:0] pick;

  // Ready once every sub-bank has loaded its first slot
  always_ff @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else if (ready_valid == '1) init_done <= 1'b1;
  end

  // Take the lowest sub-bank with a ready slot that the macros do not read next cycle
  assign eligible = ready_valid & ~busy;

  always_comb begin
    pick = '0;
    for (int subbank = NUM_SUBBANKS - 1; subbank >= 0; subbank--) begin
      if (eligible[subbank]) pick = SUBBANK_W'(subbank);
    end
  end

  assign head_valid = (eligible != '0);
  assign head_slot  = {pick, ready_row[pick]};

  // Free rows per sub-bank, each keeping one slot ready
  for (genvar subbank = 0; subbank < NUM_SUBBANKS; subbank++) begin : g_subbank
    logic                   taken;
    logic                   freed;
    logic                   refill;
    logic [     GROUPS-1:0] group_any;
    logic [    GROUP_W-1:0] group;
    logic [GROUP_ROWS-1:0]  group_rows;
    logic [ROW_W-GROUP_W-1:0] offset;
    logic [      ROW_W-1:0] lowest;

    assign taken  = pop && (pick == SUBBANK_W'(subbank));
    assign freed  = push && (subbank_of(push_slot) == SUBBANK_W'(subbank));
    assign refill = (!ready_valid[subbank] || taken) && (free_map[subbank] != '0);

    // Find the lowest free row in two levels of sixteen
    always_comb begin
      for (int index = 0; index < GROUPS; index++) begin
        group_any[index] = (free_map[subbank][index*GROUP_ROWS+:GROUP_ROWS] != '0);
      end
      group = '0;
      for (int index = GROUPS - 1; index >= 0; index--) begin
        if (group_any[index]) group = GROUP_W'(index);
      end
      group_rows = free_map[subbank][group*GROUP_ROWS+:GROUP_ROWS];
      offset = '0;
      for (int index = GROUP_ROWS - 1; index >= 0; index--) begin
        if (group_rows[index]) offset = (ROW_W - GROUP_W)'(index);
      end
    end

    assign lowest = {group, offset};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        free_map[subbank]    <= '1;
        ready_valid[subbank] <= 1'b0;
        ready_row[subbank]   <= '0;
      end else begin
        if (refill) begin
          free_map[subbank][lowest] <= 1'b0;
          ready_valid[subbank]      <= 1'b1;
          ready_row[subbank]        <= lowest;
        end else if (taken) begin
          ready_valid[subbank] <= 1'b0;
        end
        if (freed) free_map[subbank][row_of(push_slot)] <= 1'b1;
      end
    end
  end

endmodule

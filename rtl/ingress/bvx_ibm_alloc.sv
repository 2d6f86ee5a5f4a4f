// Ingress slot allocator

module bvx_ibm_alloc
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            release_valid,
  input  logic [     ISLOT_W-1:0]         release_slot,
  input  logic                            discard_valid,
  input  logic [     ISLOT_W-1:0]         discard_slot,
  input  logic                            exclude_valid,
  input  logic [   SUBBANK_W-1:0]         exclude_subbank,
  output logic [             1:0]         free_valid,
  output logic [             1:0][ISLOT_W-1:0] free_slot,
  input  logic [             1:0]         free_pop,
  output logic [       ISLOT_W:0]         free_count
);

  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = SUBBANK_ROWS / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP);

  logic [             1:0]                   returned_valid;
  logic [             1:0][     ISLOT_W-1:0] returned_slot;
  logic [    SUBBANKS-1:0][SUBBANK_ROWS-1:0] free_map;
  logic [    SUBBANKS-1:0]                   head_valid;
  logic [    SUBBANKS-1:0][       ROW_W-1:0] head_row;
  logic [    SUBBANKS-1:0]                   eligible;
  logic [   SUBBANK_W-1:0]                   low;
  logic [   SUBBANK_W-1:0]                   high;

  // Lowest set bit of a sub-bank map, in two levels of sixteen
  function automatic logic [ROW_W-1:0] lowest_row(logic [SUBBANK_ROWS-1:0] map);
    logic [GROUPS-1:0] group_any;
    logic [GROUP_W-1:0] group;
    logic [GROUP_W-1:0] member;
    logic [GROUP-1:0] bits;
    for (int index = 0; index < GROUPS; index++) group_any[index] = |map[index*GROUP+:GROUP];
    group = '0;
    for (int index = GROUPS - 1; index >= 0; index--) if (group_any[index]) group = GROUP_W'(index);
    bits   = map[group*GROUP+:GROUP];
    member = '0;
    for (int index = GROUP - 1; index >= 0; index--) if (bits[index]) member = GROUP_W'(index);
    lowest_row = {group, member};
  endfunction

  // Register freed slots before they reach the maps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned_valid <= '0;
    end else begin
      returned_valid <= {discard_valid, release_valid};
    end
  end

  always_ff @(posedge clk) returned_slot <= {discard_slot, release_slot};

  // Offer the lowest and the highest sub-bank with a ready slot, skipping the one
  // the buffer reads next cycle
  always_comb begin
    for (int bank = 0; bank < SUBBANKS; bank++) begin
      eligible[bank] = head_valid[bank] &&
                       !(exclude_valid && (exclude_subbank == SUBBANK_W'(bank)));
    end
    low = '0;
    for (int bank = SUBBANKS - 1; bank >= 0; bank--) if (eligible[bank]) low = SUBBANK_W'(bank);
    high = '0;
    for (int bank = 0; bank < SUBBANKS; bank++) if (eligible[bank]) high = SUBBANK_W'(bank);
  end

  assign free_valid[0] = |eligible;
  assign free_valid[1] = (|eligible) && (low != high);
  assign free_slot[0]  = {low, head_row[low]};
  assign free_slot[1]  = {high, head_row[high]};

  // Keep one ready slot per sub-bank outside its map, refilled in the cycle it goes
  for (genvar bank = 0; bank < SUBBANKS; bank++) begin : g_subbank
    logic [SUBBANK_ROWS-1:0] pool;
    logic [       ROW_W-1:0] pick;
    logic                    taken;

    always_comb begin
      pool = free_map[bank];
      for (int index = 0; index < 2; index++) begin
        if (returned_valid[index] && (subbank_of(returned_slot[index]) == SUBBANK_W'(bank)))
          pool[row_of(returned_slot[index])] = 1'b1;
      end
    end

    assign pick  = lowest_row(pool);
    assign taken = (free_pop[0] && (low == SUBBANK_W'(bank))) ||
                   (free_pop[1] && (high == SUBBANK_W'(bank)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        free_map[bank]   <= '1;
        head_valid[bank] <= 1'b0;
        head_row[bank]   <= '0;
      end else if (!head_valid[bank] || taken) begin
        free_map[bank]       <= pool;
        free_map[bank][pick] <= 1'b0;
        head_valid[bank]     <= |pool;
        head_row[bank]       <= pick;
      end else begin
        free_map[bank] <= pool;
      end
    end
  end

  // Free slots, counted when they are handed back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= (ISLOT_W + 1)'(ING_SLOTS);
    end else begin
      free_count <= free_count + (ISLOT_W + 1)'(release_valid) + (ISLOT_W + 1)'(discard_valid)
                    - (ISLOT_W + 1)'(free_pop[0]) - (ISLOT_W + 1)'(free_pop[1]);
    end
  end

endmodule

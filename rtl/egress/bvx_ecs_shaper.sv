// Credit scheduler port shapers

module bvx_ecs_shaper
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [                 6:0] breakout,
    input logic [                 7:0] overspeed,
    input logic [NUM_LANES*RATE_W-1:0] port_rate,
    input logic [        CREDIT_W-1:0] credit,

    // Changes in the bytes and cells that flows are expected to bring, one per bank
    input logic        [FLOW_BANKS-1:0]                    charge_valid,
    input logic        [FLOW_BANKS-1:0][       LANE_W-1:0] charge_lane,
    input logic signed [FLOW_BANKS-1:0][BYTE_CHARGE_W-1:0] charge_bytes,
    input logic signed [FLOW_BANKS-1:0][CELL_CHARGE_W-1:0] charge_cells,

    // Lanes with tokens left, and room under one cell per cycle
    output logic [NUM_LANES-1:0] lane_open,
    output logic                 cell_open
);

  typedef logic signed [TOKEN_W-1:0] token_t;
  typedef logic signed [BYTE_CHARGE_W:0] lane_charge_t;
  typedef logic signed [CELL_CHARGE_W:0] cell_charge_t;

  // Scale each port by its programmed rate, or by its lanes times the overspeed
  logic [NUM_LANES-1:0][    SCALE_W-1:0] scale;
  logic [NUM_LANES-1:0][INCREMENT_W-1:0] increment;
  token_t                                burst_tokens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale        <= '0;
      increment    <= '0;
      burst_tokens <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [RATE_W-1:0] rate;
        rate = port_rate[RATE_W*lane+:RATE_W];
        if (rate != '0) begin
          scale[lane] <= SCALE_W'(rate);
        end else begin
          scale[lane] <= SCALE_W'({overspeed, 4'b0000}) << port_width_log2(breakout, LANE_W'(lane));
        end
        increment[lane] <= INCREMENT_W'(scale[lane]) * INCREMENT_W'(LANE_TOKENS);
      end
      burst_tokens <= token_t'(credit) <<< (TOKEN_FRACTION_W + BURST_SHIFT);
    end
  end

  // Sum the charges of every bank per lane
  lane_charge_t [NUM_LANES-1:0] lane_charge;
  cell_charge_t                 cell_charge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_charge <= '0;
      cell_charge <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_charge_t sum;
        sum = '0;
        for (int bank = 0; bank < FLOW_BANKS; bank++) begin
          if (charge_valid[bank] && (charge_lane[bank] == LANE_W'(lane))) begin
            sum = sum + lane_charge_t'($signed(charge_bytes[bank]));
          end
        end
        lane_charge[lane] <= sum;
      end
      begin
        cell_charge_t sum;
        sum = '0;
        for (int bank = 0; bank < FLOW_BANKS; bank++) begin
          if (charge_valid[bank]) sum = sum + cell_charge_t'($signed(charge_cells[bank]));
        end
        cell_charge <= sum;
      end
    end
  end

  // Fill the buckets up to the burst depth, and trim a bucket above it back to the depth. The
  // fill is registered from the previous count, so a bucket can pass the depth by one increment.
  // A trim is followed by a cycle without fill, because the count it sees does not hold the trim.
  token_t [NUM_LANES-1:0] tokens;
  token_t [NUM_LANES-1:0] fill;
  logic   [NUM_LANES-1:0] trimmed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens  <= '0;
      fill    <= '0;
      trimmed <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        tokens[lane]  <= tokens[lane] + fill[lane] - (token_t'(lane_charge[lane]) <<< TOKEN_FRACTION_W);
        trimmed[lane] <= 1'b0;
        if (trimmed[lane]) begin
          fill[lane] <= '0;
        end else if (tokens[lane] >= burst_tokens) begin
          fill[lane]    <= burst_tokens - tokens[lane];
          trimmed[lane] <= 1'b1;
        end else begin
          fill[lane] <= token_t'(increment[lane]);
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) lane_open[lane] = !tokens[lane][TOKEN_W-1];
  end

  // Add one cell per cycle, the rate of egress admission, up to a burst
  typedef logic signed [CELL_TOKEN_W-1:0] cell_token_t;

  cell_token_t cell_tokens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_tokens <= '0;
    end else begin
      cell_token_t cell_fill;
      cell_fill = (cell_tokens < cell_token_t'(CELL_BURST)) ? cell_token_t'(1) : '0;
      cell_tokens <= cell_tokens + cell_fill - cell_token_t'(cell_charge);
    end
  end

  assign cell_open = !cell_tokens[CELL_TOKEN_W-1];

endmodule

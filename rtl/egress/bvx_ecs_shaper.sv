// Credit scheduler port shapers

module bvx_ecs_shaper
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [              6:0] breakout,
    input logic [              7:0] overspeed,
    input logic [NUM_LANES*RATE_W-1:0] port_rate,
    input logic [     CREDIT_W-1:0] credit,

    // Grants issued
    input logic              charge_valid,
    input logic [LANE_W-1:0] charge_lane,

    // Cell estimates of the grants
    input logic                cell_charge_valid,
    input logic [CHARGE_W-1:0] cell_charge,

    // Lanes with tokens left, and room under one cell per cycle
    output logic [NUM_LANES-1:0] lane_open,
    output logic                 cell_open
);

  typedef logic signed [TOKEN_W-1:0] token_t;

  // Scale each port by its programmed rate, or by its lanes times the overspeed
  logic [NUM_LANES-1:0][    SCALE_W-1:0] scale;
  logic [NUM_LANES-1:0][INCREMENT_W-1:0] increment;
  token_t                                charge_tokens;
  token_t                                burst_tokens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale         <= '0;
      increment     <= '0;
      charge_tokens <= '0;
      burst_tokens  <= '0;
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
      charge_tokens <= token_t'(credit) <<< TOKEN_FRACTION_W;
      burst_tokens  <= token_t'(credit) <<< (TOKEN_FRACTION_W + BURST_SHIFT);
    end
  end

  // Precompute the two addends so that the bucket takes one add per cycle
  token_t [NUM_LANES-1:0] add_idle;
  token_t [NUM_LANES-1:0] add_charged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_idle    <= '0;
      add_charged <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        add_idle[lane]    <= token_t'(increment[lane]);
        add_charged[lane] <= token_t'(increment[lane]) - charge_tokens;
      end
    end
  end

  // Register the charge
  logic              charged;
  logic [LANE_W-1:0] charged_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charged      <= 1'b0;
      charged_lane <= '0;
    end else begin
      charged      <= charge_valid;
      charged_lane <= charge_lane;
    end
  end

  // Fill the buckets up to the burst depth. The full flag is registered from the previous
  // count, so a bucket can pass its cap by two increments.
  token_t [NUM_LANES-1:0] tokens;
  logic   [NUM_LANES-1:0] full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens <= '0;
      full   <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic   hit;
        token_t addend;
        hit = charged && (charged_lane == LANE_W'(lane));
        if (full[lane]) addend = hit ? -charge_tokens : '0;
        else addend = hit ? add_charged[lane] : add_idle[lane];
        tokens[lane] <= tokens[lane] + addend;
        full[lane]   <= tokens[lane] >= burst_tokens;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) lane_open[lane] = !tokens[lane][TOKEN_W-1];
  end

  // Add one cell per cycle, the rate of egress admission, and take each estimate
  typedef logic signed [CELL_TOKEN_W-1:0] cell_token_t;

  cell_token_t cell_tokens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_tokens <= '0;
    end else begin
      cell_token_t addend;
      addend = (cell_tokens < cell_token_t'(CELL_BURST)) ? cell_token_t'(1) : '0;
      if (cell_charge_valid) addend = addend - cell_token_t'(cell_charge);
      cell_tokens <= cell_tokens + addend;
    end
  end

  assign cell_open = !cell_tokens[CELL_TOKEN_W-1];

endmodule

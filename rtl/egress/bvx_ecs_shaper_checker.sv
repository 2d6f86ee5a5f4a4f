// Credit scheduler shaper checker

module bvx_ecs_shaper_checker
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic        [NUM_LANES-1:0][TOKEN_W-1:0]            tokens,
    input logic signed [  TOKEN_W-1:0]                         charge_tokens,
    input logic signed [CELL_TOKEN_W-1:0]                      cell_tokens
);

  // A lane can only owe the attempts that were in flight when it still had tokens
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_port_debt :
    assert property (@(posedge clk) disable iff (!rst_n)
        $signed(tokens[lane]) >= -charge_tokens * $signed(TOKEN_W'(NUM_CLASSES + 1)));
  end

  // Every list can owe at most one grant of the largest estimate
  a_cell_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_tokens >= -$signed(CELL_TOKEN_W'((NUM_EQUEUES + 2) * (1 << (CHARGE_W - 1)))));

  a_cell_cap :
  assert property (@(posedge clk) disable iff (!rst_n) cell_tokens <= $signed(CELL_TOKEN_W'(CELL_BURST)));

endmodule

bind bvx_ecs_shaper bvx_ecs_shaper_checker u_shaper_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tokens(tokens),
    .charge_tokens(charge_tokens),
    .cell_tokens(cell_tokens)
);

// Credit scheduler shaper checker

module bvx_ecs_shaper_checker
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic        [NUM_LANES-1:0][TOKEN_W-1:0] tokens,
    input logic signed [  CELL_TOKEN_W-1:0]         cell_tokens
);

  // Every bucket stays far from wrapping. Outstanding expectations are bounded by the buffer,
  // 2^21 bytes and 2^13 cells, and the refill caps the positive side.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_port_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        ($signed(tokens[lane]) < $signed(TOKEN_W'(64'sd1 <<< (TOKEN_W - 2))))
        && ($signed(tokens[lane]) > -$signed(TOKEN_W'(64'sd1 <<< (TOKEN_W - 2)))));
  end

  a_cell_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cell_tokens < $signed(CELL_TOKEN_W'(1 << (CELL_TOKEN_W - 2))))
      && (cell_tokens > -$signed(CELL_TOKEN_W'(1 << (CELL_TOKEN_W - 2)))));

endmodule

bind bvx_ecs_shaper bvx_ecs_shaper_checker u_shaper_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tokens(tokens),
    .cell_tokens(cell_tokens)
);

// FIFO checker

module bvx_fifo_checker #(
  parameter int unsigned DEPTH = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               in_valid,
  input logic               in_ready,
  input logic               out_valid,
  input logic               out_ready,
  input logic [COUNT_W-1:0] count
);

  // Count stays within depth, where the count width allows more
  if ((2 ** COUNT_W) - 1 > DEPTH) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  end

  // Full refuses and empty offers nothing
  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_W'(DEPTH)) |-> !in_ready);

  a_empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid);

  // Count follows the handshakes
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> count == $past(count) + COUNT_W'($past(in_valid && in_ready))
                                - COUNT_W'($past(out_valid && out_ready)));

endmodule

bind bvx_fifo bvx_fifo_checker #(
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count(count)
);

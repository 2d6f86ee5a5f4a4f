// Round-robin arbiter

module bvx_rr_arbiter #(
  parameter int unsigned N = 4,
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic [N-1:0]       request,
  input  logic               advance,
  output logic [N-1:0]       grant,
  output logic [INDEX_W-1:0] grant_index,
  output logic               grant_valid
);

  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_request = request & priority_mask;
  assign masked_grant   = masked_request & ~(masked_request - 1'b1);
  assign plain_grant    = request & ~(request - 1'b1);
  assign grant          = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid    = (request != '0);

  // Encode grant
  always_comb begin
    grant_index = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) grant_index = INDEX_W'(index);
    end
  end

  // Rotate priority past the winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && grant_valid) begin
      priority_mask <= ~((grant << 1) - 1'b1);
    end
  end

endmodule

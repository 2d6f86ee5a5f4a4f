// Lane round robin for port contexts

module bvx_eps_lane_arbiter #(
  parameter int unsigned N = 8
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic [N-1:0][N-1:0] owner_mask,
  input  logic [N-1:0]        request,
  output logic [N-1:0]        grant,
  output logic                grant_valid
);

  logic [N-1:0]        priority_mask;
  logic [N-1:0]        next_mask;
  logic [N-1:0][N-1:0] owned;
  logic [N-1:0]        has_lane;
  logic [N-1:0]        wrapped;
  logic [N-1:0][N-1:0] first_lane;
  logic [N-1:0][N-1:0] after_first;
  logic [N-1:0][N-1:0] ahead;

  // Lanes of every context
  always_comb begin
    for (int port = 0; port < N; port++) begin
      for (int lane = 0; lane < N; lane++) owned[port][lane] = owner_mask[lane][port];
    end
  end

  // Find the first lane of every context in turn from the pointer
  always_comb begin
    for (int port = 0; port < N; port++) begin
      logic [N-1:0] later;
      logic [N-1:0] pick;
      later             = owned[port] & priority_mask;
      pick              = (later != '0) ? later : owned[port];
      has_lane[port]    = (owned[port] != '0);
      wrapped[port]     = (later == '0);
      first_lane[port]  = pick & ~(pick - 1'b1);
      after_first[port] = ~((first_lane[port] << 1) - 1'b1);
    end
  end

  // Order the contexts by that lane. The order is worked out from flops alone, so that a late request
  // passes only a few gates to its grant, because the third-read, beat and skip-read arbiters follow one
  // another in one cycle.
  always_comb begin
    for (int port = 0; port < N; port++) begin
      for (int other = 0; other < N; other++) begin
        ahead[port][other] = !has_lane[other] || (has_lane[port] && ((!wrapped[port] && wrapped[other]) ||
            ((wrapped[port] == wrapped[other]) && ((first_lane[port] & (first_lane[other] - 1'b1)) != '0))));
      end
    end
  end

  // Grant the requesting context ahead of every other requester
  always_comb begin
    for (int port = 0; port < N; port++) begin
      grant[port] = request[port] && has_lane[port];
      for (int other = 0; other < N; other++) begin
        if (other != port && request[other] && !ahead[port][other]) grant[port] = 1'b0;
      end
    end
  end

  assign grant_valid = ((request & has_lane) != '0);

  // Rotate the pointer past the lane that won
  always_comb begin
    next_mask = '0;
    for (int port = 0; port < N; port++) next_mask = next_mask | (after_first[port] & {N{grant[port]}});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) priority_mask <= '1;
    else if (grant_valid) priority_mask <= next_mask;
  end

endmodule

// Strict and deficit-weighted choice among a few requesters

module bvx_dsp_class
  import bvx_pkg::*;
#(
  parameter int unsigned N = 8,
  parameter int unsigned DEFICIT_W = 26,
  parameter int unsigned QUANTUM_SHIFT = 14,
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic [N-1:0]         busy,
  input  logic [N-1:0]         active,
  input  logic [N-1:0]         strict,
  input  logic [N*8-1:0]       weight,
  input  logic                 choose,
  output logic [INDEX_W-1:0]   chosen,
  output logic                 found,
  input  logic                 charge,
  input  logic [INDEX_W-1:0]   charge_index,
  input  logic [BALANCE_W-1:0] charge_bytes
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  deficit_t [N-1:0]   deficit;
  logic [N-1:0]       strict_busy;
  logic [N-1:0]       weighted_busy;
  logic [N-1:0]       weighted_active;
  logic [N-1:0]       candidate;
  logic [INDEX_W-1:0] strict_index;
  logic [INDEX_W-1:0] weighted_index;
  logic               weighted_found;
  logic               replenish;
  logic               lone;
  logic [N-1:0]       request;
  logic [N-1:0]       positive;
  logic [N-1:0]       positive_after_refill;

  // Only the index form of the grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N-1:0] weighted_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  assign strict_busy     = busy & strict;
  assign weighted_busy   = busy & ~strict;
  assign weighted_active = (busy | active) & ~strict;

  assign candidate = weighted_busy & positive;

  // Highest strict requester first
  always_comb begin
    strict_index = '0;
    for (int index = 0; index < N; index++) begin
      if (strict_busy[index]) strict_index = INDEX_W'(index);
    end
  end

  // Rotate among weighted requesters with credit left, or refill every active one and rotate among the
  // waiting ones that one quantum lifts above zero. A requester whose token is in service or on its
  // way back is active. The round does not end while it still has credit, and it gets its refill, so
  // a single queue keeps its share although it is away for every service. Only a requester that is
  // alone restarts from one quantum, so a long service leaves no debt to hold it back later.
  assign replenish = (strict_busy == '0) && ((weighted_active & positive) == '0) && (weighted_busy != '0);
  assign lone      = (weighted_active & (weighted_active - 1'b1)) == '0;
  assign request   = !replenish ? candidate : lone ? weighted_busy : (weighted_busy & positive_after_refill);

  bvx_rr_arbiter #(
    .N(N)
  ) u_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .advance(choose && (strict_busy == '0)),
    .grant(weighted_grant),
    .grant_index(weighted_index),
    .grant_valid(weighted_found)
  );

  assign found  = (strict_busy != '0) || weighted_found;
  assign chosen = (strict_busy != '0) ? strict_index : weighted_index;

  // Work out every outcome from the flops, and let the late choose signal only select one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit               <= '0;
      positive              <= '0;
      positive_after_refill <= '1;
    end else begin
      for (int index = 0; index < N; index++) begin
        deficit_t   quantum;
        deficit_t   cost;
        deficit_t   kept;
        deficit_t   refilled;
        deficit_t   refilled_twice;
        deficit_t   restarted;
        deficit_t   restarted_twice;
        logic [7:0] share;
        logic       refill;

        share = weight[8*index+:8];
        if (share == '0) share = 8'd1;
        quantum = deficit_t'({1'b0, share}) <<< QUANTUM_SHIFT;
        cost = '0;
        if (charge && charge_index == INDEX_W'(index) && !strict[index]) cost = deficit_t'({1'b0, charge_bytes});

        kept            = deficit[index] - cost;
        refilled        = deficit[index] + quantum - cost;
        refilled_twice  = deficit[index] + (quantum <<< 1) - cost;
        restarted       = quantum - cost;
        restarted_twice = (quantum <<< 1) - cost;
        refill          = choose && replenish && weighted_active[index];

        if (!refill) begin
          deficit[index]               <= kept;
          positive[index]              <= (kept > 0);
          positive_after_refill[index] <= (refilled > 0);
        end else if (lone) begin
          deficit[index]               <= restarted;
          positive[index]              <= (restarted > 0);
          positive_after_refill[index] <= (restarted_twice > 0);
        end else begin
          deficit[index]               <= refilled;
          positive[index]              <= (refilled > 0);
          positive_after_refill[index] <= (refilled_twice > 0);
        end
      end
    end
  end

endmodule

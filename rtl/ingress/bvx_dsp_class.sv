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

  assign strict_busy   = busy & strict;
  assign weighted_busy = busy & ~strict;

  assign candidate = weighted_busy & positive;

  // Highest strict requester first
  always_comb begin
    strict_index = '0;
    for (int index = 0; index < N; index++) begin
      if (strict_busy[index]) strict_index = INDEX_W'(index);
    end
  end

  // Rotate among weighted requesters with credit left, or refill them all and rotate among those that
  // one quantum lifts above zero. A lone requester restarts from one quantum, so a long service
  // neither stalls it nor leaves a debt that would hold it back once others arrive.
  assign replenish = (strict_busy == '0) && (candidate == '0) && (weighted_busy != '0);
  assign lone      = (weighted_busy & (weighted_busy - 1'b1)) == '0;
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

  // Keep the sign of each deficit, with and without a refill, in flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit               <= '0;
      positive              <= '0;
      positive_after_refill <= '1;
    end else begin
      for (int index = 0; index < N; index++) begin
        deficit_t base;
        deficit_t quantum;
        logic [7:0] share;
        share = weight[8*index+:8];
        if (share == '0) share = 8'd1;
        quantum = deficit_t'({1'b0, share});
        quantum = quantum <<< QUANTUM_SHIFT;
        base = deficit[index];
        if (choose && replenish && weighted_busy[index]) base = lone ? quantum : base + quantum;
        if (charge && charge_index == INDEX_W'(index) && !strict[index]) begin
          base = base - deficit_t'({1'b0, charge_bytes});
        end
        deficit[index]               <= base;
        positive[index]              <= (base > 0);
        positive_after_refill[index] <= (base + quantum > 0);
      end
    end
  end

endmodule

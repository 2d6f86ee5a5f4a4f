// Strict and deficit-weighted choice among a few requesters

module bvx_dsp_class
  import bvx_pkg::*;
#(
  parameter int unsigned N = 8,
  parameter int unsigned DEFICIT_W = 26,
  parameter int unsigned QUANTUM_SHIFT = 14,
  parameter bit          BORROW = 1'b0,
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic [N-1:0]         busy,
  input  logic [N-1:0]         away,
  input  logic [N-1:0]         strict,
  input  logic [N*8-1:0]       weight,
  input  logic                 choose,
  input  logic                 take,
  output logic [INDEX_W-1:0]   chosen,
  output logic                 found,
  output logic                 ready,
  output logic                 waiting,
  output logic                 alone,
  input  logic                 charge,
  input  logic [INDEX_W-1:0]   charge_index,
  input  logic [BALANCE_W-1:0] charge_bytes
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  deficit_t [N-1:0]   deficit;
  logic [N-1:0]       eligible;
  logic [N-1:0]       strict_eligible;
  logic [N-1:0]       weighted_eligible;
  logic [INDEX_W-1:0] strict_index;
  logic [INDEX_W-1:0] weighted_index;
  logic               weighted_found;
  logic               replenish;
  logic               lone;
  logic [N-1:0]       credited;
  logic [N-1:0]       served;
  logic [N-1:0]       lendable;
  logic               borrow;
  logic [N-1:0]       request;
  logic [N-1:0]       positive;
  logic [N-1:0]       positive_after_refill;

  logic [N-1:0]       weighted_grant;

  // A requester whose token is in service or on its way back is eligible but cannot be popped
  assign eligible          = busy | away;
  assign strict_eligible   = eligible & strict;
  assign weighted_eligible = eligible & ~strict;
  assign waiting           = (eligible != '0);

  // Highest strict requester first, and the turn waits for it while it is away
  always_comb begin
    strict_index = '0;
    for (int index = 0; index < N; index++) begin
      if (strict_eligible[index]) strict_index = INDEX_W'(index);
    end
  end

  // Rotate among busy weighted requesters with credit left. A round ends only when no eligible
  // requester has credit, and every eligible one is refilled, so one that is away keeps its share and
  // the others wait for it once their own credit is spent. Only a requester that is alone restarts
  // from one quantum, so a long service leaves no debt.
  assign replenish = (strict_eligible == '0) && ((weighted_eligible & positive) == '0) && (weighted_eligible != '0);
  assign lone      = (weighted_eligible & (weighted_eligible - 1'b1)) == '0;
  assign credited  = !replenish ? (weighted_eligible & positive)
                   : lone ? weighted_eligible : (weighted_eligible & positive_after_refill);
  assign served    = credited & busy;

  // With BORROW, a turn that only away requesters have credit for goes to a busy weighted one
  // that owes less than one quantum, and the level idles only once every busy requester owes a
  // quantum or more. The debt comes off later refills, which keeps the shares over time.
  assign lendable  = busy & ~strict & positive_after_refill;
  assign borrow    = BORROW && (served == '0) && (lendable != '0);
  assign request   = borrow ? lendable : served;

  bvx_rr_arbiter #(
    .N(N)
  ) u_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .advance(take && (strict_eligible == '0)),
    .grant(weighted_grant),
    .grant_index(weighted_index),
    .grant_valid(weighted_found)
  );

  assign found  = (strict_eligible != '0) || (credited != '0);
  assign chosen = (strict_eligible != '0) ? strict_index : weighted_index;
  assign ready  = (strict_eligible != '0) ? busy[strict_index] : weighted_found;

  // No other requester could take the next turn, and a borrowed turn is never unbound
  assign alone = (strict_eligible != '0) || (!borrow && ((request & ~weighted_grant) == '0));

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
        refill          = choose && replenish && weighted_eligible[index];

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

// Class selection of one port

module bvx_eps_class_select
  import bvx_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic [  NUM_CLASSES-1:0] eligible,
  input  logic [  NUM_CLASSES-1:0] strict,
  input  logic [NUM_CLASSES*8-1:0] weight,
  input  logic                     take,
  output logic                     select_valid,
  output logic [      CLASS_W-1:0] select_class
);

  logic [    CLASS_W-1:0] current;
  logic [            7:0] credit;
  logic [NUM_CLASSES-1:0] strict_eligible;
  logic [NUM_CLASSES-1:0] weighted;
  logic [NUM_CLASSES-1:0] rotated;
  logic [    CLASS_W-1:0] strict_class;
  logic [    CLASS_W-1:0] rotated_first;
  logic [    CLASS_W-1:0] weighted_class;
  logic                   stay;
  logic [            7:0] next_weight;

  assign strict_eligible = eligible & strict;
  assign weighted        = eligible & ~strict;

  // Highest strict class first
  always_comb begin
    strict_class = '0;
    for (int index = 0; index < NUM_CLASSES; index++) begin
      if (strict_eligible[index]) strict_class = CLASS_W'(index);
    end
  end

  // Stay on the current class while its turn lasts
  assign stay = weighted[current] && (credit != '0);

  // Otherwise the first weighted class after the current one
  assign rotated = (weighted >> ({1'b0, current} + 1'b1)) | (weighted << (CLASS_W'(NUM_CLASSES - 1) - current));

  always_comb begin
    rotated_first = '0;
    for (int index = NUM_CLASSES - 1; index >= 0; index--) begin
      if (rotated[index]) rotated_first = CLASS_W'(index);
    end
  end

  assign weighted_class = stay ? current : current + 1'b1 + rotated_first;

  assign select_valid = (eligible & (strict | weighted)) != '0;
  assign select_class = (strict_eligible != '0) ? strict_class : weighted_class;

  // A zero weight still gets one packet a turn
  assign next_weight = weight[weighted_class*8+:8];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current <= '0;
      credit  <= '0;
    end else if (take && (strict_eligible == '0)) begin
      if (stay) begin
        credit <= credit - 1'b1;
      end else begin
        current <= weighted_class;
        credit  <= (next_weight == '0) ? '0 : next_weight - 1'b1;
      end
    end
  end

endmodule

// Credit scheduler arrival queue

module bvx_ecs_arrivals
  import bvx_pkg::*;
  import bvx_ecs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arrival for this bank
    input logic                  in_valid,
    input logic [    FLOW_W-1:0] in_flow,
    input logic [CELL_LEN_W-1:0] in_bytes,

    // Hand every arrival to the bank at once, for a peer reset
    input logic drain,

    // Oldest arrival toward the bank
    output logic                       out_valid,
    output logic                       out_forced,
    output logic [         FLOW_W-1:0] out_flow,
    output logic [ARRIVAL_BYTES_W-1:0] out_bytes,
    output logic [ARRIVAL_CELLS_W-1:0] out_cells,
    input  logic                       take
);

  localparam int unsigned COUNT_W = $clog2(ARRIVAL_DEPTH + 1);
  localparam int unsigned INDEX_W = $clog2(ARRIVAL_DEPTH);
  localparam int unsigned AGE_W = $clog2(ARRIVAL_PATIENCE + 1);

  logic [ARRIVAL_DEPTH-1:0][         FLOW_W-1:0] entry_flow;
  logic [ARRIVAL_DEPTH-1:0][ARRIVAL_BYTES_W-1:0] entry_bytes;
  logic [ARRIVAL_DEPTH-1:0][ARRIVAL_CELLS_W-1:0] entry_cells;
  logic [      INDEX_W-1:0]                      head;
  logic [      INDEX_W-1:0]                      tail;
  logic [      COUNT_W-1:0]                      count;
  logic [        AGE_W-1:0]                      age;

  // Merge into the newest entry while it holds the same flow and is not leaving
  logic                                          merge;
  logic                                          push;
  logic [      INDEX_W-1:0]                      newest;
  logic [      COUNT_W-1:0]                      count_next;
  logic [        AGE_W-1:0]                      age_next;

  assign newest = tail - 1'b1;
  assign merge = in_valid && (count > (take ? COUNT_W'(1) : COUNT_W'(0)))
               && (entry_flow[newest] == in_flow)
               && (entry_cells[newest] != ARRIVAL_CELLS_W'(ARRIVAL_MERGE));
  assign push = in_valid && !merge;
  assign count_next = count + COUNT_W'(push) - COUNT_W'(take);

  // Age the oldest entry, from zero when a new one moves up
  always_comb begin
    if (take || (count == '0)) age_next = '0;
    else if (age != AGE_W'(ARRIVAL_PATIENCE)) age_next = age + 1'b1;
    else age_next = age;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head       <= '0;
      tail       <= '0;
      count      <= '0;
      age        <= '0;
      out_forced <= 1'b0;
    end else begin
      if (take) head <= head + 1'b1;
      if (push) tail <= tail + 1'b1;
      count <= count_next;
      age <= age_next;
      out_forced <= (count_next != '0)
                  && (drain || (count_next >= COUNT_W'(ARRIVAL_DEPTH - 1))
                      || (age_next == AGE_W'(ARRIVAL_PATIENCE)));
    end
  end

  always_ff @(posedge clk) begin
    if (merge) begin
      entry_bytes[newest] <= entry_bytes[newest] + ARRIVAL_BYTES_W'(in_bytes);
      entry_cells[newest] <= entry_cells[newest] + 1'b1;
    end
    if (push) begin
      entry_flow[tail]  <= in_flow;
      entry_bytes[tail] <= ARRIVAL_BYTES_W'(in_bytes);
      entry_cells[tail] <= ARRIVAL_CELLS_W'(1);
    end
  end

  assign out_valid = count != '0;
  assign out_flow  = entry_flow[head];
  assign out_bytes = entry_bytes[head];
  assign out_cells = entry_cells[head];

endmodule

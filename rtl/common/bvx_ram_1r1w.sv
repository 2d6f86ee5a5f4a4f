// One-read one-write RAM wrapper

module bvx_ram_1r1w #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned READ_LATENCY = 1,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              write,
  input  logic [ADDR_W-1:0] write_address,
  input  logic [WIDTH-1:0]  write_data,
  input  logic              read,
  input  logic [ADDR_W-1:0] read_address,
  output logic [WIDTH-1:0]  read_data
);

  // Behavioral array, mapped to macros by the synthesis flow
  logic [WIDTH-1:0] memory[DEPTH];
  logic [WIDTH-1:0] array_data;

  // Write port
  always_ff @(posedge clk) begin
    if (write) memory[write_address] <= write_data;
  end

  // Read port, old data on a same-cycle write to the same address
  always_ff @(posedge clk) begin
    if (read) array_data <= memory[read_address];
  end

  // Output register for the two-cycle variant
  if (READ_LATENCY == 2) begin : g_output_register
    logic read_delayed;

    always_ff @(posedge clk) read_delayed <= read;

    always_ff @(posedge clk) begin
      if (read_delayed) read_data <= array_data;
    end
  end else begin : g_direct
    assign read_data = array_data;
  end

endmodule

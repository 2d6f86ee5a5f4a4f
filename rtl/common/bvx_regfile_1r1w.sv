// Register-file macro wrapper

module bvx_regfile_1r1w #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 64,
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

  // Macro array with one read and one write port
  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (write) memory[write_address] <= write_data;
  end

  // Read returns the old word on a same-cycle write
  always_ff @(posedge clk) begin
    if (read) read_data <= memory[read_address];
  end

endmodule

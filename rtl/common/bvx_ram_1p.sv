// One-port RAM macro wrapper

module bvx_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 256,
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

  // Macro array, one access per cycle
  logic [WIDTH-1:0] memory[DEPTH];

  // Write wins the port; the checker flags a read in the same cycle
  always_ff @(posedge clk) begin
    if (write) memory[write_address] <= write_data;
    else if (read) read_data <= memory[read_address];
  end

endmodule

// Reorder bank pair proof harness

module bvx_formal_ero_banks #(
  parameter int unsigned DEPTH = 16,
  parameter int unsigned WIDTH = 4,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input logic              clk,
  input logic              rst_n,
  input logic              write,
  input logic              write_bank,
  input logic [ADDR_W-1:0] write_address,
  input logic [ WIDTH-1:0] write_data,
  input logic              read,
  input logic              read_bank,
  input logic [ADDR_W-1:0] read_address
);

  logic [WIDTH-1:0] read_data;
  logic             started = 1'b0;

  // The one-port checker bound to each bank holds the property
  bvx_ero_banks #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .write_bank(write_bank),
      .write_address(write_address),
      .write_data(write_data),
      .read(read),
      .read_bank(read_bank),
      .read_address(read_address),
      .read_data(read_data)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

endmodule

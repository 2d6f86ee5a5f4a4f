// Slot table on registered one-port banks

module bvx_ero_table #(
    parameter int unsigned DEPTH = 8192,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

  logic [DEPTH-1:0] live;
  logic             read_bank;
  logic             write_bank;

  // Read the bank that holds the entry and write the other one, so a read in the cycle of a
  // write to its entry returns the old data
  assign read_bank  = live[read_address];
  assign write_bank = read && !read_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) live <= '0;
    else if (write) live[write_address] <= write_bank;
  end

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

endmodule

// One-read one-write table as an array and a read register

module bvx_ram_1r1w #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned READ_LATENCY = 1,
  parameter bit PIN_FLOPS = 1'b0,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              write,
  input  logic [ADDR_W-1:0] write_address,
  input  logic [WIDTH-1:0]  write_data,
  input  logic              read,
  input  logic [ADDR_W-1:0] read_address,
  output logic [WIDTH-1:0]  read_data
);

  logic [WIDTH-1:0]  stored;
  logic [WIDTH-1:0]  array_data;
  logic              array_write;
  logic [ADDR_W-1:0] array_write_address;
  logic [WIDTH-1:0]  array_write_data;
  logic              array_read;
  logic [ADDR_W-1:0] array_read_address;

  // Register the pins a cycle ahead of the access in pin-flop mode, as the wrapper does
  if (PIN_FLOPS) begin : g_delay
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        array_write <= 1'b0;
        array_read  <= 1'b0;
      end else begin
        array_write <= write;
        array_read  <= read;
      end
    end

    always_ff @(posedge clk) begin
      array_write_address <= write_address;
      array_write_data    <= write_data;
      array_read_address  <= read_address;
    end
  end else begin : g_now
    assign array_write         = write;
    assign array_write_address = write_address;
    assign array_write_data    = write_data;
    assign array_read          = read;
    assign array_read_address  = read_address;
  end

  // Keep the array apart, so that a proof can share it between two copies of the design
  bvx_ram_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .clk(clk),
      .write(array_write),
      .write_address(array_write_address),
      .write_data(array_write_data),
      .read_address(array_read_address),
      .stored(stored)
  );

  always_ff @(posedge clk) begin
    if (array_read) array_data <= stored;
  end

  // Output register for the two-cycle variant
  if (READ_LATENCY == 2) begin : g_output_register
    localparam int unsigned DELAY = 1 + int'(PIN_FLOPS);

    logic [DELAY-1:0] read_delayed;

    always_ff @(posedge clk) begin
      if (!rst_n) read_delayed <= '0;
      else read_delayed <= DELAY'({read_delayed, read});
    end

    always_ff @(posedge clk) begin
      if (read_delayed[DELAY-1]) read_data <= array_data;
    end
  end else begin : g_direct
    assign read_data = array_data;
  end

endmodule

// Array that returns the entry at the read address before this cycle's write

module bvx_ram_array #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              write,
  input  logic [ADDR_W-1:0] write_address,
  input  logic [WIDTH-1:0]  write_data,
  input  logic [ADDR_W-1:0] read_address,
  output logic [WIDTH-1:0]  stored
);

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (write) memory[write_address] <= write_data;
  end

  assign stored = memory[read_address];

endmodule

// One-read one-write table checker

module bvx_ram_1r1w_checker #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned READ_LATENCY = 1,
  parameter bit PIN_FLOPS = 1'b0,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              clk,
  input logic              rst_n,
  input logic              write,
  input logic [ADDR_W-1:0] write_address,
  input logic [WIDTH-1:0]  write_data,
  input logic              read,
  input logic [ADDR_W-1:0] read_address,
  input logic [WIDTH-1:0]  read_data
);

  logic [       WIDTH-1:0] shadow     [DEPTH];
  logic                    written    [DEPTH];
  // Count the pin flops, which delay every read by one cycle
  localparam int unsigned LATENCY = READ_LATENCY + 32'(PIN_FLOPS);

  logic [LATENCY:0]        check_valid;
  logic [       WIDTH-1:0] check_data [LATENCY+1];

  // Keep the last value written to every entry
  always_ff @(posedge clk) begin
    if (!rst_n) for (int entry = 0; entry < DEPTH; entry++) written[entry] <= 1'b0;
    else if (write) written[write_address] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (write) shadow[write_address] <= write_data;
  end

  // Carry the expected word of each read to its return cycle
  assign check_data[0] = shadow[read_address];

  assign check_valid[0] = read && written[read_address];

  for (genvar stage = 1; stage <= LATENCY; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (!rst_n) check_valid[stage] <= 1'b0;
      else check_valid[stage] <= check_valid[stage-1];
    end

    always_ff @(posedge clk) check_data[stage] <= check_data[stage-1];
  end

  // A read returns the last value written before it, also when a write meets it
  a_read_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid[LATENCY] |-> read_data == check_data[LATENCY]);

endmodule

bind bvx_ram_1r1w bvx_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .READ_LATENCY(READ_LATENCY),
    .PIN_FLOPS(PIN_FLOPS)
) u_ram_1r1w_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write(write),
    .write_address(write_address),
    .write_data(write_data),
    .read(read),
    .read_address(read_address),
    .read_data(read_data)
);

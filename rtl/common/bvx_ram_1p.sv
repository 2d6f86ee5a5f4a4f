// One-port RAM macro wrapper

module bvx_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 256,
  parameter bit PIN_FLOPS = 1'b0,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  // Only the pin flops are reset
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic              rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic              write,
  input  logic [ADDR_W-1:0] write_address,
  input  logic [WIDTH-1:0]  write_data,
  input  logic              read,
  input  logic [ADDR_W-1:0] read_address,
  output logic [WIDTH-1:0]  read_data
);

  logic              pin_write;
  logic [ADDR_W-1:0] pin_write_address;
  logic [WIDTH-1:0]  pin_write_data;
  logic              pin_read;
  logic [ADDR_W-1:0] pin_read_address;

  // Register the access a cycle ahead of the macro when asked
  if (PIN_FLOPS) begin : g_pin_flops
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pin_write <= 1'b0;
        pin_read  <= 1'b0;
      end else begin
        pin_write <= write;
        pin_read  <= read;
      end
    end

    always_ff @(posedge clk) begin
      pin_write_address <= write_address;
      pin_write_data    <= write_data;
      pin_read_address  <= read_address;
    end
  end else begin : g_direct_pins
    assign pin_write         = write;
    assign pin_write_address = write_address;
    assign pin_write_data    = write_data;
    assign pin_read          = read;
    assign pin_read_address  = read_address;
  end

  // Macro array, one access per cycle
  logic [WIDTH-1:0] memory[DEPTH];

  // Write wins the port; the checker flags a read in the same cycle
  always_ff @(posedge clk) begin
    if (pin_write) memory[pin_write_address] <= pin_write_data;
    else if (pin_read) read_data <= memory[pin_read_address];
  end

endmodule

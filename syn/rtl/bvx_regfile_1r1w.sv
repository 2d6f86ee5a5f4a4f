// Register file on ASAP7 macros

module bvx_regfile_1r1w #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 64,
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

  localparam int unsigned MACRO_ADDR_W = (DEPTH > 64) ? 7 : 6;

  logic                    macro_write;
  logic [MACRO_ADDR_W-1:0] macro_write_address;
  logic [WIDTH-1:0]        macro_write_data;
  logic                    macro_read;
  logic [MACRO_ADDR_W-1:0] macro_read_address;

  // Register the pins a cycle ahead of the macro when asked
  if (PIN_FLOPS) begin : g_pin_flops
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        macro_write <= 1'b0;
        macro_read  <= 1'b0;
      end else begin
        macro_write <= write;
        macro_read  <= read;
      end
    end

    always_ff @(posedge clk) begin
      macro_write_address <= MACRO_ADDR_W'(write_address);
      macro_write_data    <= write_data;
      macro_read_address  <= MACRO_ADDR_W'(read_address);
    end
  end else begin : g_direct_pins
    assign macro_write         = write;
    assign macro_write_address = MACRO_ADDR_W'(write_address);
    assign macro_write_data    = write_data;
    assign macro_read          = read;
    assign macro_read_address  = MACRO_ADDR_W'(read_address);
  end

  // Choose the smaller macro that holds the depth
  if (DEPTH > 128 || WIDTH != 64) begin : g_unsupported
    $error("bvx_regfile_1r1w has no ASAP7 macro for this shape");
  end else if (DEPTH > 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk(clk),
        .wclk(clk),
        .ren_in(macro_read),
        .raddr_in(macro_read_address),
        .rdata_out(read_data),
        .wen_in(macro_write),
        .waddr_in(macro_write_address),
        .wdata_in(macro_write_data),
        .wmask_in({WIDTH{1'b1}})
    );
  end else begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk(clk),
        .wclk(clk),
        .ren_in(macro_read),
        .raddr_in(macro_read_address),
        .rdata_out(read_data),
        .wen_in(macro_write),
        .waddr_in(macro_write_address),
        .wdata_in(macro_write_data),
        .wmask_in({WIDTH{1'b1}})
    );
  end

endmodule

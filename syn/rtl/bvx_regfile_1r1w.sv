// Register file on ASAP7 macros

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

  localparam int unsigned MACRO_ADDR_W = (DEPTH > 64) ? 7 : 6;

  logic [MACRO_ADDR_W-1:0] macro_write_address;
  logic [MACRO_ADDR_W-1:0] macro_read_address;

  assign macro_write_address = MACRO_ADDR_W'(write_address);
  assign macro_read_address = MACRO_ADDR_W'(read_address);

  // Choose the smaller macro that holds the depth
  if (DEPTH > 128 || WIDTH != 64) begin : g_unsupported
    $error("bvx_regfile_1r1w has no ASAP7 macro for this shape");
  end else if (DEPTH > 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk(clk),
        .wclk(clk),
        .ren_in(read),
        .raddr_in(macro_read_address),
        .rdata_out(read_data),
        .wen_in(write),
        .waddr_in(macro_write_address),
        .wdata_in(write_data),
        .wmask_in({WIDTH{1'b1}})
    );
  end else begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk(clk),
        .wclk(clk),
        .ren_in(read),
        .raddr_in(macro_read_address),
        .rdata_out(read_data),
        .wen_in(write),
        .waddr_in(macro_write_address),
        .wdata_in(write_data),
        .wmask_in({WIDTH{1'b1}})
    );
  end

endmodule

// ASAP7 one-port macro by shape

module bvx_ram_macro #(
  parameter int unsigned SHAPE = 0,
  parameter int unsigned ADDR_W = 7,
  parameter int unsigned WIDTH = 64
) (
  input  logic              clk,
  input  logic              enable,
  input  logic              write,
  input  logic [ADDR_W-1:0] address,
  input  logic [WIDTH-1:0]  write_data,
  output logic [WIDTH-1:0]  read_data
);

`define BVX_MACRO(name) \
    name u_macro ( \
        .clk(clk), \
        .ce_in(enable), \
        .we_in(write), \
        .addr_in(address), \
        .wd_in(write_data), \
        .rd_out(read_data) \
    );

  // Instantiate the macro of the chosen shape
  case (SHAPE)
    0: begin : g_128x64
      `BVX_MACRO(fakeram7_128x64)
    end
    1: begin : g_2048x39
      `BVX_MACRO(fakeram7_2048x39)
    end
    2: begin : g_256x256
      `BVX_MACRO(fakeram7_256x256)
    end
    3: begin : g_256x32
      `BVX_MACRO(fakeram7_256x32)
    end
    4: begin : g_256x34
      `BVX_MACRO(fakeram7_256x34)
    end
    5: begin : g_64x21
      `BVX_MACRO(fakeram7_64x21)
    end
    6: begin : g_64x25
      `BVX_MACRO(fakeram7_64x25)
    end
    7: begin : g_64x256
      `BVX_MACRO(fakeram7_64x256)
    end
    default: begin : g_64x28
      `BVX_MACRO(fakeram7_64x28)
    end
  endcase

`undef BVX_MACRO

endmodule

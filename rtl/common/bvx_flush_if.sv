// Unreachable destination flush

interface bvx_flush_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Destinations unreachable past the hold-down
  logic [NUM_ADAPTERS-1:0] flush;

  modport detector(output flush);

  modport queue(input flush);

endinterface

// Admitted egress cells toward reorder

interface bvx_ecell_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic         valid;
  logic         ready;
  egress_cell_t info;

  modport source(output valid, input ready, output info);
  modport sink(input valid, output ready, input info);

endinterface

// Cells read from the ingress buffer

interface bvx_icell_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic              valid;
  logic              ready;
  ingress_cell_t     info;
  logic [SLOT_W-1:0] data;

  modport source(output valid, input ready, output info, output data);
  modport sink(input valid, output ready, input info, input data);
  modport monitor(input valid, input ready, input info);

endinterface

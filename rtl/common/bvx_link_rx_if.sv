// One link receive buffer to egress admission

interface bvx_link_rx_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic              cell_valid;
  logic              cell_ready;
  cell_header_t      header;
  logic [SLOT_W-1:0] data;

  modport link(output cell_valid, input cell_ready, output header, output data);
  modport admission(input cell_valid, output cell_ready, input header, input data);

endinterface

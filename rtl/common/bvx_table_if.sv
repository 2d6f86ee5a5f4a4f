// Read port of a configuration table

interface bvx_table_if #(
  parameter int unsigned ADDR_W = 9,
  parameter int unsigned DATA_W = 11
) (
  input logic clk,
  input logic rst_n
);

  // Data follows the address by one cycle
  logic              read;
  logic [ADDR_W-1:0] address;
  logic [DATA_W-1:0] data;

  modport reader(output read, output address, input data);
  modport owner(input read, input address, output data);

endinterface

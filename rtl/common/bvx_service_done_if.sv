// End of one queue_id service, toward credit accounting and the dispatcher

interface bvx_service_done_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                 valid;
  logic [IQUEUE_W-1:0]  queue_id;
  logic [BALANCE_W-1:0] bytes;
  logic [ISLOT_W:0]     cells;
  logic [7:0]           packets;
  logic                 empty;

  modport source(output valid, output queue_id, output bytes, output cells, output packets, output empty);
  modport sink(input valid, input queue_id, input bytes, input cells, input packets, input empty);

endinterface

// Credit top-up from credit accounting to the queue service engine

interface bvx_topup_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                 valid;
  logic [IQUEUE_W-1:0]  queue_id;
  logic [BALANCE_W-1:0] bytes;
  logic [ISLOT_W:0]     cells;

  modport source(output valid, output queue_id, output bytes, output cells);
  modport sink(input valid, input queue_id, input bytes, input cells);

endinterface

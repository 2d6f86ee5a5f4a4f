// Queue service requests from the dispatcher to the ingress buffer

interface bvx_service_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                 valid;
  logic                 ready;
  logic [IQUEUE_W-1:0]  queue_id;
  logic [BALANCE_W-1:0] budget;
  logic [7:0]           max_packets;

  modport source(output valid, input ready, output queue_id, output budget, output max_packets);
  modport sink(input valid, output ready, input queue_id, input budget, input max_packets);

endinterface

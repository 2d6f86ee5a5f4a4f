// Eligibility tokens from credit accounting to the dispatcher

interface bvx_token_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                 valid;
  logic [IQUEUE_W-1:0]  queue_id;
  logic [BALANCE_W-1:0] budget;

  modport source(output valid, output queue_id, output budget);
  modport sink(input valid, input queue_id, input budget);

endinterface

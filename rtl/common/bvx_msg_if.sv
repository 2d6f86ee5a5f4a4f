// Control message channel

interface bvx_msg_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic          valid;
  logic          ready;
  peer_message_t message;

  modport source(output valid, input ready, output message);
  modport sink(input valid, output ready, input message);

endinterface

// Sprayer to one link transmit side

interface bvx_link_tx_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Data cell, handed over whole
  logic              cell_valid;
  logic              cell_ready;
  cell_header_t      header;
  logic [SLOT_W-1:0] data;

  // Control message for one destination adapter
  logic              msg_valid;
  logic              msg_ready;
  peer_message_t     message;

  modport sprayer(
      output cell_valid,
      input cell_ready,
      output header,
      output data,
      output msg_valid,
      input msg_ready,
      output message
  );

  modport link(
      input cell_valid,
      output cell_ready,
      input header,
      input data,
      input msg_valid,
      output msg_ready,
      input message
  );

endinterface

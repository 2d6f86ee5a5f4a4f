// Lossless multicast permits at the dispatcher

interface bvx_permit_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic [NUM_CLASSES-1:0] wanted;
  logic [NUM_CLASSES-1:0] available;
  logic                   bind_valid;
  logic [CLASS_W-1:0]     bind_class;
  logic [SEQ_W-1:0]       bind_packet_seq;
  logic [ADAPTER_W:0]     bind_members;

  modport dispatcher(
      output wanted,
      input available,
      output bind_valid,
      output bind_class,
      output bind_packet_seq,
      output bind_members
  );
  modport permits(
      input wanted,
      output available,
      input bind_valid,
      input bind_class,
      input bind_packet_seq,
      input bind_members
  );

endinterface

// Lossless multicast permits at the dispatcher

interface bvx_permit_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic [NUM_CLASSES-1:0]  wanted;
  logic [NUM_CLASSES-1:0]  available;
  logic [NUM_CLASSES-1:0]  pending;
  logic                    bind_valid;
  logic [CLASS_W-1:0]      bind_class;
  logic [SEQ_W-1:0]        bind_packet_seq;
  logic [ADAPTER_W:0]      bind_members;
  logic [NUM_ADAPTERS-1:0] bind_adapters;

  // Last cell of a permit packet gone from the sprayer, sent or dropped
  logic                    last_valid;
  logic [CLASS_W-1:0]      last_class;

  // Send limit ended, so drop the rest of the class's current packet
  logic [NUM_CLASSES-1:0]  cut;

  modport dispatcher(
      output wanted,
      input available,
      output pending,
      output bind_valid,
      output bind_class,
      output bind_packet_seq,
      output bind_members,
      output bind_adapters,
      output last_valid,
      output last_class,
      input cut
  );
  modport permits(
      input wanted,
      output available,
      input pending,
      input bind_valid,
      input bind_class,
      input bind_packet_seq,
      input bind_members,
      input bind_adapters,
      input last_valid,
      input last_class,
      output cut
  );

endinterface

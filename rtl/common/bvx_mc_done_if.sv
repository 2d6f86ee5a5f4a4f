// Lossless multicast packets finished by reassembly

interface bvx_mc_done_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                 valid;
  logic [ADAPTER_W-1:0] source;
  logic [CLASS_W-1:0]   tclass;
  logic [SEQ_W-1:0]     packet_seq;

  modport reassembly(output valid, output source, output tclass, output packet_seq);
  modport permits(input valid, input source, input tclass, input packet_seq);

endinterface

// Reassembly toward the output queues

interface bvx_epacket_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Chain link between two cells of one packet
  logic               link_valid;
  logic [ESLOT_W-1:0] link_from;
  logic [ESLOT_W-1:0] link_to;

  // Whole packet to enqueue
  logic               packet_valid;
  logic               packet_ready;
  egress_packet_t     packet;

  // Chain of cells to free
  logic               free_valid;
  logic               free_ready;
  logic [ESLOT_W-1:0] free_head;
  logic [CELL_INDEX_W:0] free_cells;

  modport reassembly(
      output link_valid,
      output link_from,
      output link_to,
      output packet_valid,
      input packet_ready,
      output packet,
      output free_valid,
      input free_ready,
      output free_head,
      output free_cells
  );

  modport queues(
      input link_valid,
      input link_from,
      input link_to,
      input packet_valid,
      output packet_ready,
      input packet,
      input free_valid,
      output free_ready,
      input free_head,
      input free_cells
  );

endinterface

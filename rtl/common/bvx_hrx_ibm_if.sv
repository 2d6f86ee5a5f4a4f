// Host receive to ingress buffer

interface bvx_hrx_ibm_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  localparam int unsigned TAIL_W = HOST_W / 2;

  // Beat acceptance
  logic                                    ready;

  // Slots offered for the cells that complete in this cycle, in two sub-banks
  // that the cell buffer does not read in the next cycle
  logic            [        1:0]              free_valid;
  logic            [        1:0][ISLOT_W-1:0] free_slot;
  logic            [        1:0]              free_pop;

  // Free slots that lossy packets may still take, beyond the lossless reservation
  logic            [ISLOT_W:0]                lossy_spare;

  // Whole-cell writes, a cell and a short tail cell at most
  logic                                    cell_write;
  logic            [ISLOT_W-1:0]           cell_slot;
  logic            [ SLOT_W-1:0]           cell_data;
  logic                                    tail_write;
  logic            [ISLOT_W-1:0]           tail_slot;
  logic            [ TAIL_W-1:0]           tail_data;

  // Chain link from cell i to cell i+2 of one packet, so a reader follows two
  // interleaved chains and has a cycle to spare on each link read
  logic                                    link_valid;
  logic            [ISLOT_W-1:0]           link_from;
  logic            [ISLOT_W-1:0]           link_to;

  // Packet end, good or dropped, with the slot of the second cell
  logic                                    packet_valid;
  ingress_packet_t                         packet;
  logic            [ISLOT_W-1:0]           packet_second;

  modport hrx(
      input ready,
      input free_valid,
      input free_slot,
      output free_pop,
      input lossy_spare,
      output cell_write,
      output cell_slot,
      output cell_data,
      output tail_write,
      output tail_slot,
      output tail_data,
      output link_valid,
      output link_from,
      output link_to,
      output packet_valid,
      output packet,
      output packet_second
  );

  modport ibm(
      output ready,
      output free_valid,
      output free_slot,
      input free_pop,
      output lossy_spare,
      input cell_write,
      input cell_slot,
      input cell_data,
      input tail_write,
      input tail_slot,
      input tail_data,
      input link_valid,
      input link_from,
      input link_to,
      input packet_valid,
      input packet,
      input packet_second
  );

endinterface

// Host receive to ingress buffer

interface bvx_hrx_ibm_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Beat acceptance
  logic                                         ready;

  // Free slot at the head of the free list
  logic                                         free_valid;
  logic            [  ISLOT_W-1:0]              free_slot;
  logic                                         free_pop;

  // Bank writes of one host beat
  logic            [NUM_BANKS-1:0]              bank_write;
  logic            [NUM_BANKS-1:0][ISLOT_W-1:0] bank_slot;
  logic            [NUM_BANKS-1:0][ BANK_W-1:0] bank_data;

  // Chain link from cell i to cell i+2 of one packet, so a reader follows two
  // interleaved chains and has a cycle to spare on each next-pointer read
  logic                                         link_valid;
  logic            [  ISLOT_W-1:0]              link_from;
  logic            [  ISLOT_W-1:0]              link_to;

  // Packet end, good or dropped, with the slot of the second cell
  logic                                         packet_valid;
  ingress_packet_t                              packet;
  logic            [  ISLOT_W-1:0]              packet_second;

  modport hrx(
      input ready,
      input free_valid,
      input free_slot,
      output free_pop,
      output bank_write,
      output bank_slot,
      output bank_data,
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
      input bank_write,
      input bank_slot,
      input bank_data,
      input link_valid,
      input link_from,
      input link_to,
      input packet_valid,
      input packet,
      input packet_second
  );

endinterface

// Output queues to the port scheduler

interface bvx_eq_read_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Number of ports that read a slot
  localparam int unsigned FANOUT_W = $clog2(NUM_LANES + 1);

  // Queues holding a whole packet
  logic           [NUM_EQUEUES-1:0]              nonempty;

  // Head packet of one queue and the slot of its second cell, answered three cycles later
  logic                                          pop_valid;
  logic           [   EQUEUE_W-1:0]              pop_queue;
  logic                                          packet_valid;
  egress_packet_t                                packet;
  logic           [       FANOUT_W-1:0]                packet_fanout;
  logic           [    ESLOT_W-1:0]              packet_second;

  // Newest unstarted packet of a paused class handed back to the head of its queue
  logic                                          return_valid;
  logic           [   EQUEUE_W-1:0]              return_queue;
  logic           [    ESLOT_W-1:0]              return_slot;

  // Reads of the slot two cells further on, answered two cycles later
  logic                                          skip_read;
  logic           [    ESLOT_W-1:0]              skip_slot;
  logic           [    ESLOT_W-1:0]              skip_data;

  // Reads of the slot three cells further on, answered two cycles later
  logic                                          third_read;
  logic           [    ESLOT_W-1:0]              third_slot;
  logic           [    ESLOT_W-1:0]              third_data;

  // Bank reads of one host beat, answered three cycles later
  logic           [  NUM_BANKS-1:0]              bank_read;
  logic           [  NUM_BANKS-1:0][ESLOT_W-1:0] bank_slot;
  logic           [  NUM_BANKS-1:0][ BANK_W-1:0] bank_data;

  // Slot release after the last read
  logic                                          free_valid;
  logic           [    ESLOT_W-1:0]              free_slot;
  logic           [   EQUEUE_W-1:0]              free_queue;
  logic           [       FANOUT_W-1:0]                free_fanout;

  modport queues(
      output nonempty,
      input pop_valid,
      input pop_queue,
      output packet_valid,
      output packet,
      output packet_fanout,
      output packet_second,
      input return_valid,
      input return_queue,
      input return_slot,
      input skip_read,
      input skip_slot,
      output skip_data,
      input third_read,
      input third_slot,
      output third_data,
      input bank_read,
      input bank_slot,
      output bank_data,
      input free_valid,
      input free_slot,
      input free_queue,
      input free_fanout
  );

  modport port_scheduler(
      input nonempty,
      output pop_valid,
      output pop_queue,
      input packet_valid,
      input packet,
      input packet_fanout,
      input packet_second,
      output return_valid,
      output return_queue,
      output return_slot,
      output skip_read,
      output skip_slot,
      input skip_data,
      output third_read,
      output third_slot,
      input third_data,
      output bank_read,
      output bank_slot,
      input bank_data,
      output free_valid,
      output free_slot,
      output free_queue,
      output free_fanout
  );

endinterface

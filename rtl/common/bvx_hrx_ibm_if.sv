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

  // Class and source lane of the packet that takes the offered slots
  logic            [CLASS_W-1:0]              pop_class;
  logic            [ LANE_W-1:0]              pop_lane;

  // Admission at the first beat: free slots beyond the lossless reservation, the cells of
  // a maximum packet, lossy classes under their limit and lossless lanes and classes under
  // their headroom, each with room for a maximum packet
  logic            [  ISLOT_W:0]              lossy_spare;
  logic            [CELL_INDEX_W:0]           max_cells;
  logic            [NUM_CLASSES-1:0]          class_room;
  logic            [    PAUSE_W-1:0]          flow_room;

  // Whole-cell writes, a cell and a short tail cell at most
  logic                                    cell_write;
  logic            [ISLOT_W-1:0]           cell_slot;
  logic            [ SLOT_W-1:0]           cell_data;
  logic                                    tail_write;
  logic            [ISLOT_W-1:0]           tail_slot;
  logic            [ TAIL_W-1:0]           tail_data;

  // Chain link from cell i to cell i+3 of one packet, so a reader follows three
  // interleaved chains and has two cycles to spare on each link read
  logic                                    link_valid;
  logic            [ISLOT_W-1:0]           link_from;
  logic            [ISLOT_W-1:0]           link_to;

  // Last beat of a packet that admission took, with the cells it holds, for pause
  logic                                    end_valid;
  logic            [ LANE_W-1:0]           end_lane;
  logic            [CLASS_W-1:0]           end_class;
  logic            [CELL_INDEX_W:0]        end_cells;

  // Packet end, good or dropped, with the slots of the second and third cells, a good packet that
  // admission refused at its first beat, and the cells that its last beat counted
  logic                                    packet_valid;
  ingress_packet_t                         packet;
  logic            [ISLOT_W-1:0]           packet_second;
  logic            [ISLOT_W-1:0]           packet_third;
  logic                                    packet_over_class;
  logic                                    packet_over_headroom;
  logic            [CELL_INDEX_W:0]        packet_counted;

  modport hrx(
      input ready,
      input free_valid,
      input free_slot,
      output free_pop,
      output pop_class,
      output pop_lane,
      input lossy_spare,
      input max_cells,
      input class_room,
      input flow_room,
      output cell_write,
      output cell_slot,
      output cell_data,
      output tail_write,
      output tail_slot,
      output tail_data,
      output link_valid,
      output link_from,
      output link_to,
      output end_valid,
      output end_lane,
      output end_class,
      output end_cells,
      output packet_valid,
      output packet,
      output packet_second,
      output packet_third,
      output packet_over_class,
      output packet_over_headroom,
      output packet_counted
  );

  modport ibm(
      output ready,
      output free_valid,
      output free_slot,
      input free_pop,
      input pop_class,
      input pop_lane,
      output lossy_spare,
      output max_cells,
      output class_room,
      output flow_room,
      input cell_write,
      input cell_slot,
      input cell_data,
      input tail_write,
      input tail_slot,
      input tail_data,
      input link_valid,
      input link_from,
      input link_to,
      input end_valid,
      input end_lane,
      input end_class,
      input end_cells,
      input packet_valid,
      input packet,
      input packet_second,
      input packet_third,
      input packet_over_class,
      input packet_over_headroom,
      input packet_counted
  );

endinterface

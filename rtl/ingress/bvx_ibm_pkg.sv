// Ingress buffer manager definitions

package bvx_ibm_pkg;

  import bvx_pkg::*;

  // Queue counters and sublists
  localparam int unsigned QCOUNT_W = ICOUNT_W;
  localparam int unsigned SUBLISTS = 3;
  localparam int unsigned SUBLIST_W = 2;
  localparam int unsigned CELLS_W = CELL_INDEX_W + 1;
  localparam int unsigned QUEUE_ADDR_W = $clog2(NUM_IQUEUES);
  localparam int unsigned SIGNED_BUDGET_W = BALANCE_W + 1;

  // Cell buffer rows, a slot is its sub-bank then its row
  localparam int unsigned SUBBANK_ROWS = 256;
  localparam int unsigned SUBBANKS = ING_SLOTS / SUBBANK_ROWS;
  localparam int unsigned SUBBANK_W = $clog2(SUBBANKS);
  localparam int unsigned ROW_W = $clog2(SUBBANK_ROWS);
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned MACROS = SLOT_W / MACRO_W;
  localparam int unsigned TAIL_MACROS = (HOST_W / 2) / MACRO_W;

  // Service engine queues
  localparam int unsigned ENGINE_WAITING = 4;
  localparam int unsigned ENGINE_OUT_DEPTH = 8;

  // Packet descriptor kept in the packet list
  typedef struct packed {
    logic [ISLOT_W-1:0]   head;
    logic [ISLOT_W-1:0]   second;
    logic [ISLOT_W-1:0]   third;
    logic [ISLOT_W-1:0]   tail;
    logic [CELLS_W-1:0]   cells;
    logic [PKT_LEN_W-1:0] bytes;
    logic [FPORT_W-1:0]   dst_port;
    logic [ADAPTER_W-1:0] dst_adapter;
    logic [LANE_W-1:0]    dst_lane;
    logic [CLASS_W-1:0]   tclass;
    logic [LANE_W-1:0]    src_lane;
    logic                 multicast;
    logic [MCGROUP_W-1:0] mc_group;
  } packet_info_t;

  localparam int unsigned PACKET_INFO_W = $bits(packet_info_t);

  // Append of one packet, as seen by the dequeue side
  typedef struct packed {
    logic                 valid;
    logic [IQUEUE_W-1:0]  queue_id;
    logic [SUBLIST_W-1:0] sublist;
    logic                to_first;
    logic [QCOUNT_W-1:0] packets;
    packet_info_t        info;
  } append_t;

  // Enqueue-side queue entry
  typedef struct packed {
    logic [SUBLISTS-1:0][ISLOT_W-1:0] tail;
    logic [SUBLIST_W-1:0]             sublist;
    logic [QCOUNT_W-1:0]              packets;
    logic [QCOUNT_W-1:0]              cells;
  } tail_entry_t;

  // Dequeue-side totals, shared with the enqueue side
  typedef struct packed {
    logic [QCOUNT_W-1:0] packets;
    logic [QCOUNT_W-1:0] cells;
  } dequeue_totals_t;

  // Dequeue-side queue entry
  typedef struct packed {
    packet_info_t [SUBLISTS-1:0] info;
    logic [SUBLISTS-1:0]         known;
    logic [SUBLIST_W-1:0]        sublist;
    dequeue_totals_t             totals;
  } head_entry_t;

  // Sub-bank and row of a slot, each reading only its own bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SUBBANK_W-1:0] subbank_of(logic [ISLOT_W-1:0] slot);
    subbank_of = slot[ISLOT_W-1-:SUBBANK_W];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [ISLOT_W-1:0] slot);
    row_of = slot[ROW_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sublist of the packet after one of the given sublist
  function automatic logic [SUBLIST_W-1:0] following_sublist(logic [SUBLIST_W-1:0] sublist);
    following_sublist = (sublist == SUBLIST_W'(SUBLISTS - 1)) ? '0 : sublist + 1'b1;
  endfunction

  // Queue of packets
  function automatic logic [IQUEUE_W-1:0] queue_of(logic multicast, logic [FPORT_W-1:0] port,
                                                   logic [CLASS_W-1:0] tclass);
    queue_of = multicast ? mcq_index(tclass) : voq_index(port, tclass);
  endfunction

endpackage

// Egress queue constants

package bvx_eoq_pkg;
  import bvx_pkg::*;

  // Read latency of a beat on the queue read interface
  localparam int unsigned BANK_READ_LATENCY = 3;

  // Cycles from a pop to its packet on the queue read interface
  localparam int unsigned POP_LATENCY = 3;

  // Row sub-banks of one-port macros, eight macros across a slot
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
  localparam int unsigned NUM_SUBBANKS = EGR_SLOTS / MACRO_DEPTH;
  localparam int unsigned SUBBANK_W = $clog2(NUM_SUBBANKS);
  localparam int unsigned MACROS_PER_SLOT = SLOT_W / MACRO_W;
  localparam int unsigned MACROS_PER_BANK = BANK_W / MACRO_W;

  // Reads counted per slot, up to one per local port
  localparam int unsigned REFCOUNT_W = $clog2(NUM_LANES + 1);

  // Each helper takes a whole slot number and returns one field of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SUBBANK_W-1:0] subbank_of(logic [ESLOT_W-1:0] slot);
    return slot[ESLOT_W-1-:SUBBANK_W];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [ESLOT_W-1:0] slot);
    return slot[ROW_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

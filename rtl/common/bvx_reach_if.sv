// Link usability and reachability for the sprayer

interface bvx_reach_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic [NUM_LINKS-1:0]                   usable;
  logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] adapters;
  logic [NUM_LINKS-1:0]                   multicast_usable;
  logic [NUM_LINKS-1:0]                   peer_xoff;
  logic [NUM_ADAPTERS-1:0]                reachable;

  // Per-group multicast check, not read by the dispatcher
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] unreached;
  /* verilator lint_on UNUSEDSIGNAL */

  modport monitor(
      output usable,
      output adapters,
      output multicast_usable,
      output peer_xoff,
      output unreached,
      output reachable
  );

  modport sprayer(
      input usable,
      input adapters,
      input multicast_usable,
      input peer_xoff,
      input unreached,
      input reachable
  );

endinterface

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

  modport monitor(output usable, output adapters, output multicast_usable, output peer_xoff);
  modport sprayer(input usable, input adapters, input multicast_usable, input peer_xoff);

endinterface

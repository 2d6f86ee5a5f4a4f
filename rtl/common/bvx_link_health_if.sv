// One link and the health monitor

interface bvx_link_health_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Receive side events
  logic                    block_lock;
  logic                    reach_valid;
  logic [NUM_ADAPTERS-1:0] reach_adapters;
  logic                    hec_error;
  logic                    crc_error;

  // Link state from the monitor
  logic                    flush;

  // Transmit side state
  logic                    peer_xoff;
  logic                    local_xoff;

  // Transmit side drained, and link in service
  logic                    tx_empty;
  logic                    up;

  // Reported for plane checks, which this release does not make yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PLANE_W-1:0]      reach_plane;
  logic                    cell_good;
  /* verilator lint_on UNUSEDSIGNAL */

  modport link(
      output block_lock,
      output reach_valid,
      output reach_plane,
      output reach_adapters,
      output hec_error,
      output crc_error,
      output cell_good,
      input up,
      input flush,
      output tx_empty,
      output peer_xoff,
      output local_xoff
  );

  modport monitor(
      input block_lock,
      input reach_valid,
      input reach_plane,
      input reach_adapters,
      input hec_error,
      input crc_error,
      input cell_good,
      output up,
      output flush,
      input tx_empty,
      input peer_xoff,
      input local_xoff
  );

endinterface

// Peer restart requests

interface bvx_peer_reset_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // One peer at a time, held until done
  logic                    request;
  logic [ADAPTER_W-1:0]    adapter;
  logic                    done;

  // Peers whose restart handshake is complete
  logic [NUM_ADAPTERS-1:0] open;

  modport manager(
      output request,
      output adapter,
      output open,
      input  done
  );

  modport unit(
      input  request,
      input  adapter,
      input  open,
      output done
  );

  // A unit that releases its state in one cycle and needs no done of its own
  modport observer(
      input request,
      input adapter
  );

endinterface

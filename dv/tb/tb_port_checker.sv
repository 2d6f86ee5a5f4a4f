// Port-level checker

module tb_port_checker #(
  parameter int HostBits   = 1024,
  parameter int HostBytes  = 128,
  parameter int LaneBits   = 3,
  parameter int TxUserBits = 16,
  parameter int Links      = 16,
  parameter int LinkBits   = 128,
  parameter int AddrBits   = 16,
  parameter int DataBits   = 32,
  parameter int InitCycles = 16400
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           htx_tvalid,
  input logic                           htx_tready,
  input logic [HostBits-1:0]            htx_tdata,
  input logic [HostBytes-1:0]           htx_tkeep,
  input logic                           htx_tlast,
  input logic [LaneBits-1:0]            htx_tdest,
  input logic [TxUserBits-1:0]          htx_tuser,
  input logic [Links-1:0][LinkBits-1:0] link_tx_data,
  input logic [Links-1:0]               link_tx_valid,
  input logic [Links-1:0]               link_tx_ready,
  input logic                           psel,
  input logic                           penable,
  input logic                           pwrite,
  input logic [AddrBits-1:0]            paddr,
  input logic [DataBits-1:0]            pwdata,
  input logic                           pready,
  input logic [DataBits-1:0]            prdata,
  input logic                           pslverr,
  input logic [31:0]                    flags
);

  // Scoreboard verdict bits
  localparam int OrderBit = 2;
  localparam int LosslessBit = 3;
  localparam int DuplicateBit = 4;
  localparam int CorruptBit = 5;

  logic order_error;
  logic lossless_drop;
  logic duplicate;
  logic corrupt;

  assign order_error   = flags[OrderBit];
  assign lossless_drop = flags[LosslessBit];
  assign duplicate     = flags[DuplicateBit];
  assign corrupt       = flags[CorruptBit];

  // Invariants seen at the ports
  order_per_flow :
  assert property (@(posedge clk) !order_error)
  else $error("packet out of order within its source, port and class");

  no_lossless_drop :
  assert property (@(posedge clk) !lossless_drop)
  else $error("packet of a lossless class missing");

  no_duplicate :
  assert property (@(posedge clk) !duplicate)
  else $error("packet delivered twice");

  delivered_intact :
  assert property (@(posedge clk) !corrupt)
  else $error("packet delivered with wrong data, length, sideband or port");

  // Host transmit holds its beat until taken
  htx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    htx_tvalid && !htx_tready |=> htx_tvalid && $stable(htx_tdata) && $stable(htx_tkeep) && $stable(htx_tlast)
      && $stable(htx_tdest) && $stable(htx_tuser))
  else $error("host transmit beat changed before it was taken");

  // Link transmit holds its beat until taken
  for (genvar l = 0; l < Links; l++) begin : g_link
    link_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_tx_valid[l] && !link_tx_ready[l] |=> link_tx_valid[l] && $stable(link_tx_data[l]))
    else $error("link %0d transmit beat changed before it was taken", l);
  end

  // Register port answers in its access phase
  apb_ready :
  assert property (@(posedge clk) psel && penable |-> pready)
  else $error("pready low in an access phase");

  // Count cycles since reset, cycle 0 being the first edge with rst_n high
  logic [31:0] since_reset;
  logic        initializing;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != '1) since_reset <= since_reset + 1;
  end

  assign initializing = !rst_n || since_reset < InitCycles;

  // Refuse every access in reset and initialization, and none after
  apb_refused_in_reset :
  assert property (@(posedge clk) psel && penable && initializing |-> pslverr && prdata == '0)
  else $error("APB access in cycle %0d of reset or initialization not refused (pslverr %b, prdata %08x)",
              since_reset, pslverr, prdata);

  apb_taken_after_init :
  assert property (@(posedge clk) psel && penable && !initializing |-> !pslverr)
  else $error("APB access to %04x refused in cycle %0d after reset", paddr, since_reset);

  // Hold the transfer from setup into its access phase
  apb_setup_to_access :
  assert property (@(posedge clk) psel && !penable |=> psel && penable && $stable(paddr) && $stable(pwrite)
    && $stable(pwdata))
  else $error("APB setup phase not followed by its access phase");

endmodule

// Queued packet events toward credit accounting

interface bvx_enqueue_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic                  valid;
  logic [IQUEUE_W-1:0]   queue_id;
  logic [PKT_LEN_W-1:0]  bytes;
  logic [CELL_INDEX_W:0] cells;
  logic [ADAPTER_W-1:0]  dst_adapter;
  logic [LANE_W-1:0]     dst_lane;

  modport source(output valid, output queue_id, output bytes, output cells, output dst_adapter, output dst_lane);
  modport sink(input valid, input queue_id, input bytes, input cells, input dst_adapter, input dst_lane);

endinterface

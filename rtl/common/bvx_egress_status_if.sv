// Egress buffer state for the credit scheduler

interface bvx_egress_status_if
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // Cell arrival per flow, at admission
  logic                                 arrival_valid;
  logic [FLOW_W-1:0]                    arrival_flow;
  logic [CELL_LEN_W-1:0]                arrival_bytes;
  logic                                 arrival_multicast;

  // Unicast sequence numbers skipped by reorder
  logic                                 skip_valid;
  logic [ADAPTER_W-1:0]                 skip_source;

  // Occupancy in slots
  logic [NUM_EQUEUES-1:0][ECOUNT_W-1:0] queue_slots;
  logic [ECOUNT_W-1:0]                  total_slots;
  logic                                 admission_stall;

  modport queues(
      output arrival_valid,
      output arrival_flow,
      output arrival_bytes,
      output arrival_multicast,
      output queue_slots,
      output total_slots,
      output admission_stall
  );

  modport reorder(output skip_valid, output skip_source);

  modport scheduler(
      input arrival_valid,
      input arrival_flow,
      input arrival_bytes,
      input arrival_multicast,
      input skip_valid,
      input skip_source,
      input queue_slots,
      input total_slots,
      input admission_stall
  );

endinterface

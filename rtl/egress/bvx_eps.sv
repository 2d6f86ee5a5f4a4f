// Egress port scheduler and host transmit

module bvx_eps
  import bvx_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  config_t               cfg,
  bvx_eq_read_if.port_scheduler queues,
  output logic                  tvalid,
  input  logic                  tready,
  output logic [HOST_W-1:0]     tdata,
  output logic [HOST_BYTES-1:0] tkeep,
  output logic                  tlast,
  output logic [LANE_W-1:0]     tdest,
  output logic [HTX_USER_W-1:0] tuser,
  input  logic [PAUSE_W-1:0]    pause_in,
  output eps_events_t           events
);

  assign queues.pop_valid = 1'b0;
  assign queues.pop_queue = '0;
  assign queues.next_read = 1'b0;
  assign queues.next_slot = '0;
  assign queues.bank_read = '0;
  assign queues.bank_slot = '0;
  assign queues.free_valid = 1'b0;
  assign queues.free_slot = '0;
  assign tvalid = 1'b0;
  assign tdata = '0;
  assign tkeep = '0;
  assign tlast = 1'b0;
  assign tdest = '0;
  assign tuser = '0;
  assign events = '0;

endmodule

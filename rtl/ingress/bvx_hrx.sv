// Host receive and segmentation

module bvx_hrx
  import bvx_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  config_t                  cfg,
  input  logic                     tvalid,
  output logic                     tready,
  input  logic [HOST_W-1:0]        tdata,
  input  logic [HOST_BYTES-1:0]    tkeep,
  input  logic                     tlast,
  input  logic [LANE_W-1:0]        tid,
  input  logic [HRX_USER_W-1:0]    tuser,
  bvx_table_if.reader              port_map,
  bvx_hrx_ibm_if.hrx               buffer,
  output hrx_events_t              events
);

  assign tready = 1'b0;
  assign port_map.read = 1'b0;
  assign port_map.address = '0;
  assign buffer.free_pop = 1'b0;
  assign buffer.bank_write = '0;
  assign buffer.bank_slot = '0;
  assign buffer.bank_data = '0;
  assign buffer.link_valid = 1'b0;
  assign buffer.link_from = '0;
  assign buffer.link_to = '0;
  assign buffer.packet_valid = 1'b0;
  assign buffer.packet = '0;
  assign buffer.packet_second = '0;
  assign events = '0;

endmodule

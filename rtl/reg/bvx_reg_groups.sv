// Multicast group tables

module bvx_reg_groups
  import bvx_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    clear,
  input  logic [MCGROUP_W-1:0]    clear_group,
  input  logic                    write,
  input  logic [MCGROUP_W-1:0]    write_group,
  input  logic [NUM_ADAPTERS-1:0] write_adapters,
  input  logic [NUM_LANES-1:0]    write_lanes,
  bvx_table_if.owner              adapter_table,
  bvx_table_if.owner              lane_table,
  output logic [NUM_MC_GROUPS-1:0] group_valid
);

  logic                    table_write;
  logic [MCGROUP_W-1:0]    table_group;
  logic [NUM_ADAPTERS-1:0] table_adapters;
  logic [NUM_LANES-1:0]    table_lanes;

  // Clear every group during initialization, then take software writes
  assign table_write    = clear || write;
  assign table_group    = clear ? clear_group : write_group;
  assign table_adapters = clear ? '0 : write_adapters;
  assign table_lanes    = clear ? '0 : write_lanes;

  // Mark a group valid while its adapter set is not empty
  always_ff @(posedge clk) begin
    if (!rst_n) group_valid <= '0;
    else if (write) group_valid[write_group] <= (write_adapters != '0);
  end

  // Adapter sets for the dispatcher
  bvx_ram_1r1w #(
      .DEPTH(NUM_MC_GROUPS),
      .WIDTH(NUM_ADAPTERS),
      .READ_LATENCY(1)
  ) u_adapters (
      .clk(clk),
      .rst_n(rst_n),
      .write(table_write),
      .write_address(table_group),
      .write_data(table_adapters),
      .read(adapter_table.read),
      .read_address(adapter_table.address),
      .read_data(adapter_table.data)
  );

  // Local lane sets for the output queues
  bvx_ram_1r1w #(
      .DEPTH(NUM_MC_GROUPS),
      .WIDTH(NUM_LANES),
      .READ_LATENCY(1)
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .write(table_write),
      .write_address(table_group),
      .write_data(table_lanes),
      .read(lane_table.read),
      .read_address(lane_table.address),
      .read_data(lane_table.data)
  );

endmodule

// Egress cell links for the transmit side

module bvx_eoq_links
  import bvx_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Cell written into the buffer
  input logic               cell_write,
  input logic [ESLOT_W-1:0] cell_slot,
  input logic               cell_first,

  // Chain link from reassembly
  input logic               link_valid,
  input logic [ESLOT_W-1:0] link_from,
  input logic [ESLOT_W-1:0] link_to,

  // Successor of a slot, answered in the next cycle
  input  logic               next_read,
  input  logic [ESLOT_W-1:0] next_slot,
  output logic [ESLOT_W-1:0] next_data,

  // Slot two cells further on, answered in the next cycle
  input  logic               skip_read,
  input  logic [ESLOT_W-1:0] skip_slot,
  output logic [ESLOT_W-1:0] skip_data
);

  logic               link_write;
  logic [ESLOT_W-1:0] link_source;
  logic [ESLOT_W-1:0] link_target;
  logic [        1:0] pair_valid;
  logic [ESLOT_W-1:0] pair_to     [2];
  logic [ESLOT_W-1:0] before_data;
  logic               first_data;
  logic               skip_write;
  logic [ESLOT_W-1:0] skip_write_address;
  logic [ESLOT_W-1:0] skip_write_data;

  // Register each link before it addresses the tables
  always_ff @(posedge clk) begin
    if (!rst_n) link_write <= 1'b0;
    else link_write <= link_valid;
  end

  always_ff @(posedge clk) begin
    link_source <= link_from;
    link_target <= link_to;
  end

  // Successor of each slot
  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1)
  ) u_next (
    .clk(clk),
    .rst_n(rst_n),
    .write(link_write),
    .write_address(link_source),
    .write_data(link_target),
    .read(next_read),
    .read_address(next_slot),
    .read_data(next_data)
  );

  // Predecessor of each slot and first-cell flag, to find the cell two back
  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
  ) u_before (
    .clk(clk),
    .rst_n(rst_n),
    .write(link_write),
    .write_address(link_target),
    .write_data(link_source),
    .read(link_write),
    .read_address(link_source),
    .read_data(before_data)
  );

  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(1),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
  ) u_first (
    .clk(clk),
    .rst_n(rst_n),
    .write(cell_write),
    .write_address(cell_slot),
    .write_data(cell_first),
    .read(link_write),
    .read_address(link_source),
    .read_data(first_data)
  );

  // Carry the link through the table latency
  always_ff @(posedge clk) begin
    if (!rst_n) pair_valid <= '0;
    else pair_valid <= {pair_valid[0], link_write};
  end

  always_ff @(posedge clk) begin
    pair_to[0] <= link_target;
    pair_to[1] <= pair_to[0];
  end

  // Register the predecessor before it addresses the skip table, since it comes straight from a RAM
  always_ff @(posedge clk) begin
    if (!rst_n) skip_write <= 1'b0;
    else skip_write <= pair_valid[1] && !first_data;
  end

  always_ff @(posedge clk) begin
    skip_write_address <= before_data;
    skip_write_data    <= pair_to[1];
  end

  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1)
  ) u_skip (
    .clk(clk),
    .rst_n(rst_n),
    .write(skip_write),
    .write_address(skip_write_address),
    .write_data(skip_write_data),
    .read(skip_read),
    .read_address(skip_slot),
    .read_data(skip_data)
  );

endmodule

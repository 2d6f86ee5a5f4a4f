// Cell link checker

module bvx_eoq_links_checker
  import bvx_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               cell_write,
  input logic [ESLOT_W-1:0] cell_slot,
  input logic               link_valid,
  input logic [ESLOT_W-1:0] link_from,
  input logic               next_read,
  input logic [ESLOT_W-1:0] next_slot,
  input logic               skip_write,
  input logic [ESLOT_W-1:0] skip_write_address,
  input logic               skip_read,
  input logic [ESLOT_W-1:0] skip_slot
);

  logic [EGR_SLOTS-1:0] next_written;
  logic [EGR_SLOTS-1:0] skip_written;

  // Shadow of entries written since the slot was last filled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_written <= '0;
      skip_written <= '0;
    end else begin
      if (cell_write) begin
        next_written[cell_slot] <= 1'b0;
        skip_written[cell_slot] <= 1'b0;
      end
      if (link_valid) next_written[link_from] <= 1'b1;
      if (skip_write) skip_written[skip_write_address] <= 1'b1;
    end
  end

  // The transmit side reads only links of the cell now in the slot
  a_next_written :
  assert property (@(posedge clk) disable iff (!rst_n) next_read |-> next_written[next_slot]);

  a_skip_written :
  assert property (@(posedge clk) disable iff (!rst_n) skip_read |-> skip_written[skip_slot]);

endmodule

bind bvx_eoq_links bvx_eoq_links_checker u_links_checker (
  .clk(clk),
  .rst_n(rst_n),
  .cell_write(cell_write),
  .cell_slot(cell_slot),
  .link_valid(link_write),
  .link_from(link_source),
  .next_read(next_read),
  .next_slot(next_slot),
  .skip_write(skip_write),
  .skip_write_address(skip_write_address),
  .skip_read(skip_read),
  .skip_slot(skip_slot)
);

// Cell link checker

module bvx_eoq_links_checker
  import bvx_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               cell_write,
  input logic [ESLOT_W-1:0] cell_slot,
  input logic               skip_write,
  input logic [ESLOT_W-1:0] skip_write_address,
  input logic               skip_read,
  input logic [ESLOT_W-1:0] skip_slot,
  input logic               third_write,
  input logic [ESLOT_W-1:0] third_write_address,
  input logic               third_read,
  input logic [ESLOT_W-1:0] third_slot
);

  logic [EGR_SLOTS-1:0] skip_written;
  logic [EGR_SLOTS-1:0] third_written;

  // Shadow of entries written since the slot was last filled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_written  <= '0;
      third_written <= '0;
    end else begin
      if (cell_write) begin
        skip_written[cell_slot]  <= 1'b0;
        third_written[cell_slot] <= 1'b0;
      end
      if (skip_write) skip_written[skip_write_address] <= 1'b1;
      if (third_write) third_written[third_write_address] <= 1'b1;
    end
  end

  // The transmit side reads only links of the cell now in the slot
  a_skip_written :
  assert property (@(posedge clk) disable iff (!rst_n) skip_read |-> skip_written[skip_slot]);

  a_third_written :
  assert property (@(posedge clk) disable iff (!rst_n) third_read |-> third_written[third_slot]);

endmodule

bind bvx_eoq_links bvx_eoq_links_checker u_links_checker (
  .clk(clk),
  .rst_n(rst_n),
  .cell_write(cell_write),
  .cell_slot(cell_slot),
  .skip_write(skip_write),
  .skip_write_address(skip_write_address),
  .skip_read(skip_read),
  .skip_slot(skip_slot),
  .third_write(third_write),
  .third_write_address(third_write_address),
  .third_read(third_read),
  .third_slot(third_slot)
);

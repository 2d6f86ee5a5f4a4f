// Host receive checker

module bvx_hrx_checker
  import bvx_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input logic                          run,
  input cell_size_e                    cell_size,
  input logic                          tvalid,
  input logic                          tready,
  input logic                          buffer_ready,
  input logic         [           1:0] free_valid,
  input logic         [           1:0] free_pop,
  input logic                          cell_write,
  input logic                          tail_write,
  input logic                          link_valid,
  input logic                          packet_valid,
  input drop_reason_e                  packet_drop,
  input logic         [CELL_INDEX_W:0] packet_cells,
  input logic         [ PKT_LEN_W-1:0] packet_bytes,
  input logic                          packet_refused
);

  logic [PKT_LEN_W+1:0] covered;
  logic [PKT_LEN_W+1:0] short_of_last;

  // Ready only from the run flag and the buffer
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) tready == (run && buffer_ready));

  // Nothing taken while stopped, slots only from a valid head
  a_ready_only_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) tready |-> run);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_pop[0] |-> free_valid[0] && tvalid && tready);

  a_second_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_pop[1] |-> free_pop[0] && free_valid[1]);

  // Each popped slot is written whole in the next cycle
  a_cell_written :
  assert property (@(posedge clk) disable iff (!rst_n) free_pop[0] |=> cell_write);

  a_tail_written :
  assert property (@(posedge clk) disable iff (!rst_n) free_pop[1] |=> tail_write);

  a_tail_with_cell :
  assert property (@(posedge clk) disable iff (!rst_n) tail_write |-> cell_write);

  a_link_with_cell :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> cell_write);

  // A good packet holds exactly the cells its length needs
  assign covered       = (PKT_LEN_W + 2)'(packet_cells) * (PKT_LEN_W + 2)'(cell_bytes(cell_size));
  assign short_of_last = covered - (PKT_LEN_W + 2)'(cell_bytes(cell_size));

  a_good_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid && (packet_drop == DROP_NONE) && !packet_refused |->
      (covered >= (PKT_LEN_W + 2)'(packet_bytes)) && (short_of_last < (PKT_LEN_W + 2)'(packet_bytes)));

  a_good_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid && (packet_drop == DROP_NONE) |->
      (packet_bytes >= PKT_LEN_W'(MIN_PACKET)) && (packet_bytes <= PKT_LEN_W'(MAX_PACKET)));

  // A packet refused at its first beat takes no slot
  a_refused_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid && packet_refused |-> (packet_drop == DROP_NONE) && (packet_cells == '0));

  a_cells_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid |-> packet_cells <= (CELL_INDEX_W + 1)'(MAX_CELLS));

endmodule

bind bvx_hrx bvx_hrx_checker u_hrx_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run(cfg.run),
    .cell_size(cfg.cell_size),
    .tvalid(tvalid),
    .tready(tready),
    .buffer_ready(buffer.ready),
    .free_valid(buffer.free_valid),
    .free_pop(buffer.free_pop),
    .cell_write(buffer.cell_write),
    .tail_write(buffer.tail_write),
    .link_valid(buffer.link_valid),
    .packet_valid(buffer.packet_valid),
    .packet_drop(buffer.packet.drop),
    .packet_cells(buffer.packet.cells),
    .packet_bytes(buffer.packet.bytes),
    .packet_refused(buffer.packet_over_class || buffer.packet_over_headroom)
);

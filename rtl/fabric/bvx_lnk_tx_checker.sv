// Link transmit checker

module bvx_lnk_tx_checker #(
  parameter int unsigned TX_CELLS = 4,
  parameter int unsigned OUT_DEPTH = 4,
  localparam int unsigned SLOT_ID_W = $clog2(TX_CELLS),
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   pcs_tx_valid,
  input logic                   pcs_tx_ready,
  input logic [          127:0] pcs_tx_data,
  input logic                   cell_valid,
  input logic                   cell_ready,
  input logic [          127:0] cell_header,
  input logic                   s2_valid,
  input logic [OUT_COUNT_W-1:0] out_count,
  input logic [    SLOT_ID_W:0] held_cells,
  input logic [            4:0] starts,
  input logic                   start_data,
  input logic                   data_offered,
  input logic                   peer_xoff
);

  // Plane xoff held, in cycles
  logic [3:0] xoff_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !peer_xoff) begin
      xoff_cycles <= '0;
    end else if (xoff_cycles != '1) begin
      xoff_cycles <= xoff_cycles + 1'b1;
    end
  end

  // PCS beat held until taken
  a_pcs_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) pcs_tx_valid && !pcs_tx_ready |=> pcs_tx_valid);

  a_pcs_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pcs_tx_valid && !pcs_tx_ready |=> $stable(
      pcs_tx_data
  ));

  a_pcs_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pcs_tx_valid));

  // Sprayer offer held until taken
  a_cell_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && !cell_ready |=> cell_valid);

  a_cell_header_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && !cell_ready |=> $stable(
      cell_header
  ));

  // Output queue never refuses a beat in flight
  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> out_count != OUT_COUNT_W'(OUT_DEPTH));

  // Buffer occupancy within its cells
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_cells <= (SLOT_ID_W + 1)'(TX_CELLS));

  // One boundary decision per cycle
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(starts));

  // No data cell starts under peer xoff
  a_data_held_by_xoff :
  assert property (@(posedge clk) disable iff (!rst_n) start_data |-> !peer_xoff);

  // No data header first offered later than 8 cycles after the xoff header. The receive side
  // raises peer_xoff two cycles after that beat, so the eighth cycle of peer_xoff is the first
  // one past the limit.
  a_xoff_stops_data_on_link :
  assert property (@(posedge clk) disable iff (!rst_n) peer_xoff && (xoff_cycles >= 4'd7)
                   |-> !data_offered);

endmodule

bind bvx_lnk_tx bvx_lnk_tx_checker #(
    .TX_CELLS (TX_CELLS),
    .OUT_DEPTH(OUT_DEPTH)
) u_lnk_tx_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pcs_tx_valid(pcs_tx_valid),
    .pcs_tx_ready(pcs_tx_ready),
    .pcs_tx_data(pcs_tx_data),
    .cell_valid(cell_valid),
    .cell_ready(cell_ready),
    .cell_header(cell_header),
    .s2_valid(s2_valid),
    .out_count(out_count),
    .held_cells(write_pointer - free_pointer),
    .starts({start_control, start_data, start_idle, discard_data, discard_control}),
    .start_data(start_data),
    .data_offered(header_offered),
    .peer_xoff(peer_xoff)
);

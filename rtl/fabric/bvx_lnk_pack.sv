// Control message packing

module bvx_lnk_pack
  import bvx_pkg::*;
#(
  parameter int unsigned MESSAGE_DEPTH = 2 * MAX_CTL_MESSAGES,
  parameter int unsigned CELL_DEPTH = 4,
  localparam int unsigned MESSAGE_COUNT_W = $clog2(MAX_CTL_MESSAGES + 1)
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                run,
  input  logic          [                5:0] pack_wait,
  input  logic                                msg_valid,
  output logic                                msg_ready,
  input  peer_message_t                       message,
  input  logic          [      RESTART_W-1:0] message_epoch,
  output logic                                cell_valid,
  output logic          [      ADAPTER_W-1:0] cell_peer,
  output logic          [MESSAGE_COUNT_W-1:0] cell_count,
  output logic          [      RESTART_W-1:0] cell_epoch,
  input  logic                                cell_pop,
  input  logic                                cell_discard,
  input  logic                                message_read,
  output message_t                            message_data,
  output logic                                empty
);

  localparam int unsigned POINTER_W = $clog2(MESSAGE_DEPTH);
  localparam int unsigned AGE_W = 7;
  localparam int unsigned CELL_W = RESTART_W + ADAPTER_W + MESSAGE_COUNT_W;

  logic [        POINTER_W:0] write_pointer;
  logic [        POINTER_W:0] read_pointer;
  logic [        POINTER_W:0] stored;
  logic                       accept;
  logic                       open;
  logic [      ADAPTER_W-1:0] open_peer;
  logic [      RESTART_W-1:0] open_epoch;
  logic [MESSAGE_COUNT_W-1:0] open_count;
  logic [          AGE_W-1:0] open_age;
  logic [          AGE_W-1:0] wait_limit;
  logic                       join_cell;
  logic                       start_cell;
  logic                       close_cell;
  logic [MESSAGE_COUNT_W-1:0] close_count;
  logic                       cell_in_ready;
  logic [         CELL_W-1:0] cell_out;

  // Accept messages while both stores have room
  assign stored = write_pointer - read_pointer;
  assign msg_ready = run && (stored < (POINTER_W + 1)'(MESSAGE_DEPTH)) && cell_in_ready;
  assign accept = msg_valid && msg_ready;

  // Join, open or close the packing cell. A message joins only under the epoch of the open cell,
  // so a restart record that changes meanwhile closes it.
  assign wait_limit = (pack_wait == '0) ? AGE_W'(1) : AGE_W'(pack_wait);
  assign join_cell = accept && open && (message.peer == open_peer) && (message_epoch == open_epoch)
                     && (open_age <= wait_limit);
  assign start_cell = accept && !join_cell;
  assign close_count = open_count + MESSAGE_COUNT_W'(join_cell);

  // A timed-out cell waits for descriptor room, and messages are refused meanwhile
  assign close_cell = open && (start_cell
                              || (close_count == MESSAGE_COUNT_W'(MAX_CTL_MESSAGES))
                              || ((open_age >= wait_limit) && cell_in_ready));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open       <= 1'b0;
      open_peer  <= '0;
      open_epoch <= '0;
      open_count <= '0;
      open_age   <= '0;
    end else if (start_cell) begin
      open       <= 1'b1;
      open_peer  <= message.peer;
      open_epoch <= message_epoch;
      open_count <= MESSAGE_COUNT_W'(1);
      open_age   <= AGE_W'(1);
    end else if (close_cell) begin
      open <= 1'b0;
    end else if (open) begin
      open_count <= close_count;
      if (open_age != '1) open_age <= open_age + 1'b1;
    end
  end

  // Closed cell descriptors, whose occupancy is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  bvx_fifo #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(CELL_W)
  ) u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(close_cell),
      .in_ready(cell_in_ready),
      .in_data({open_epoch, open_peer, close_count}),
      .out_valid(cell_valid),
      .out_ready(cell_pop),
      .out_data(cell_out),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cell_epoch = cell_out[CELL_W-1:ADAPTER_W+MESSAGE_COUNT_W];
  assign cell_peer = cell_out[ADAPTER_W+MESSAGE_COUNT_W-1:MESSAGE_COUNT_W];
  assign cell_count = cell_out[MESSAGE_COUNT_W-1:0];
  assign empty = !open && !cell_valid;

  // Message store
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
    end else begin
      if (accept) write_pointer <= write_pointer + 1'b1;
      if (cell_pop && cell_discard) read_pointer <= read_pointer + (POINTER_W + 1)'(cell_count);
      else if (message_read) read_pointer <= read_pointer + 1'b1;
    end
  end

  bvx_ram_1r1w #(
      .DEPTH(MESSAGE_DEPTH),
      .WIDTH($bits(message_t)),
      .READ_LATENCY(1)
  ) u_messages (
      .clk(clk),
      .rst_n(rst_n),
      .write(accept),
      .write_address(write_pointer[POINTER_W-1:0]),
      .write_data(message.message),
      .read(message_read),
      .read_address(read_pointer[POINTER_W-1:0]),
      .read_data(message_data)
  );

endmodule

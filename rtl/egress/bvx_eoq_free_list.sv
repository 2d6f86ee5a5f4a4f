// Egress free slot list

module bvx_eoq_free_list
  import bvx_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  output logic               init_done,
  input  logic               push,
  input  logic [ESLOT_W-1:0] push_slot,
  output logic               head_valid,
  output logic [ESLOT_W-1:0] head_slot,
  input  logic               pop
);

  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  logic                        init_active;
  logic [         ESLOT_W-1:0] init_index;
  logic [         ESLOT_W-1:0] write_pointer;
  logic [         ESLOT_W-1:0] read_pointer;
  logic [        ECOUNT_W-1:0] stored;
  logic                        ram_write;
  logic [         ESLOT_W-1:0] ram_write_address;
  logic [         ESLOT_W-1:0] ram_write_data;
  logic                        ram_read;
  logic [         ESLOT_W-1:0] ram_read_data;
  logic                        read_pending;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count;

  // Prefetch room is granted by the read credit instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        prefetch_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill with every slot after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_index  <= '0;
      init_done   <= 1'b0;
    end else if (init_active) begin
      init_index <= init_index + 1'b1;
      if (init_index == ESLOT_W'(EGR_SLOTS - 1)) begin
        init_active <= 1'b0;
        init_done   <= 1'b1;
      end
    end
  end

  // Write freed slots at the tail
  assign ram_write = init_active || push;
  assign ram_write_address = init_active ? init_index : write_pointer;
  assign ram_write_data = init_active ? init_index : push_slot;

  // Read ahead into the prefetch FIFO
  assign ram_read = !init_active && (stored != '0) &&
      (prefetch_count + PREFETCH_COUNT_W'(read_pending) < PREFETCH_COUNT_W'(PREFETCH_DEPTH));

  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1)
  ) u_list (
    .clk(clk),
    .rst_n(rst_n),
    .write(ram_write),
    .write_address(ram_write_address),
    .write_data(ram_write_data),
    .read(ram_read),
    .read_address(read_pointer),
    .read_data(ram_read_data)
  );

  // Track pointers and stored entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      stored        <= '0;
      read_pending  <= 1'b0;
    end else begin
      read_pending <= ram_read;
      if (init_active) begin
        if (init_index == ESLOT_W'(EGR_SLOTS - 1)) stored <= ECOUNT_W'(EGR_SLOTS);
      end else begin
        if (push) write_pointer <= write_pointer + 1'b1;
        if (ram_read) read_pointer <= read_pointer + 1'b1;
        stored <= stored + ECOUNT_W'(push) - ECOUNT_W'(ram_read);
      end
    end
  end

  bvx_fifo #(
    .DEPTH(PREFETCH_DEPTH),
    .WIDTH(ESLOT_W)
  ) u_prefetch (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(read_pending),
    .in_ready(prefetch_room),
    .in_data(ram_read_data),
    .out_valid(head_valid),
    .out_ready(pop),
    .out_data(head_slot),
    .count(prefetch_count)
  );

endmodule

// Egress slot release and chain walker

module bvx_eoq_release
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic enable,
  output logic init_done,

  // Chain links, mirrored for the walker
  input logic               link_valid,
  input logic [ESLOT_W-1:0] link_from,
  input logic [ESLOT_W-1:0] link_to,

  // Kind of each written cell
  input logic               cell_write,
  input logic [ESLOT_W-1:0] cell_slot,
  input logic               cell_multicast,
  input logic [CLASS_W-1:0] cell_class,

  // Last read of a slot by one port, with the number of ports that read it
  input logic                  host_free_valid,
  input logic [   ESLOT_W-1:0] host_free_slot,
  input logic [REFCOUNT_W-1:0] host_free_fanout,

  // Chain dropped by reassembly
  input  logic                  chain_valid,
  output logic                  chain_ready,
  input  logic [   ESLOT_W-1:0] chain_head,
  input  logic [CELL_INDEX_W:0] chain_cells,

  // Slot back to the allocator
  output logic               release_valid,
  output logic [ESLOT_W-1:0] release_slot,
  output logic               release_multicast,
  output logic [CLASS_W-1:0] release_class
);

  logic                  init_active;
  logic [   ESLOT_W-1:0] init_index;

  logic                  link_write;
  logic [   ESLOT_W-1:0] link_source;
  logic [   ESLOT_W-1:0] link_target;
  logic                  walk_active;
  logic                  walk_fresh;
  logic [           1:0] walk_wait;
  logic [   ESLOT_W-1:0] walk_slot;
  logic [CELL_INDEX_W:0] walk_left;
  logic                  walk_step;
  logic                  walk_read;
  logic [   ESLOT_W-1:0] next_data;

  logic                  drop_valid;
  logic [   ESLOT_W-1:0] drop_slot;
  logic                  drop_shared;
  logic                  request_valid;
  logic [   ESLOT_W-1:0] request_slot;
  logic                  request_shared;
  logic [REFCOUNT_W-1:0] request_fanout;
  logic                  access_valid;
  logic [   ESLOT_W-1:0] access_slot;
  logic                  access_shared;
  logic [REFCOUNT_W-1:0] access_fanout;
  logic                  count_valid;
  logic [   ESLOT_W-1:0] count_slot;
  logic                  count_shared;
  logic [REFCOUNT_W-1:0] count_fanout;
  logic [REFCOUNT_W-1:0] count_data;
  logic [REFCOUNT_W-1:0] count_current;
  logic [REFCOUNT_W-1:0] count_next;
  logic                  last_reader;
  logic [   CLASS_W:0]   kind_data;
  logic                  writeback_valid;
  logic [   ESLOT_W-1:0] writeback_slot;
  logic [REFCOUNT_W-1:0] writeback_value;
  logic                  earlier_valid;
  logic [   ESLOT_W-1:0] earlier_slot;
  logic [REFCOUNT_W-1:0] earlier_value;
  logic                  count_write;
  logic [   ESLOT_W-1:0] count_write_address;
  logic [REFCOUNT_W-1:0] count_write_value;

  // Clear the read counts after reset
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

  // Register each link before it addresses the walker table
  always_ff @(posedge clk) begin
    if (!rst_n) link_write <= 1'b0;
    else link_write <= link_valid;
  end

  always_ff @(posedge clk) begin
    link_source <= link_from;
    link_target <= link_to;
  end

  // Mirror chain links for the walker
  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
  ) u_walk_next (
    .clk(clk),
    .rst_n(rst_n),
    .write(link_write),
    .write_address(link_source),
    .write_data(link_target),
    .read(walk_read),
    .read_address(walk_slot),
    .read_data(next_data)
  );

  // Take a chain while idle
  assign chain_ready = enable && !walk_active;

  // Free one slot every third cycle, yielding to host frees
  // The link read takes two cycles through the pin flops and its result is registered before it addresses
  // the table again. A new chain waits one cycle, so that its first read follows a link registered in the
  // cycle the chain was taken.
  assign walk_step = walk_active && !walk_fresh && (walk_wait == '0) && !host_free_valid;
  assign walk_read = walk_step && (walk_left > (CELL_INDEX_W + 1)'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_fresh  <= 1'b0;
      walk_wait   <= '0;
      walk_slot   <= '0;
      walk_left   <= '0;
    end else if (chain_valid && chain_ready) begin
      walk_active <= 1'b1;
      walk_fresh  <= 1'b1;
      walk_wait   <= '0;
      walk_slot   <= chain_head;
      walk_left   <= chain_cells;
    end else if (walk_fresh) begin
      walk_fresh <= 1'b0;
    end else if (walk_wait == 2'd1) begin
      walk_wait <= '0;
      walk_slot <= next_data;
    end else if (walk_wait != '0) begin
      walk_wait <= walk_wait - 1'b1;
    end else if (walk_step) begin
      walk_left <= walk_left - 1'b1;
      walk_wait <= walk_read ? 2'd2 : 2'd0;
      if (!walk_read) walk_active <= 1'b0;
    end
  end

  // Merge host frees ahead of the walker
  assign drop_valid  = host_free_valid || walk_step;
  assign drop_slot   = host_free_valid ? host_free_slot : walk_slot;
  assign drop_shared = host_free_valid && (host_free_fanout > REFCOUNT_W'(1));

  // Register the drop before it addresses the tables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid  <= 1'b0;
      request_shared <= 1'b0;
      access_valid   <= 1'b0;
      access_shared  <= 1'b0;
      count_valid    <= 1'b0;
      count_shared   <= 1'b0;
    end else begin
      request_valid  <= drop_valid;
      request_shared <= drop_shared;
      access_valid   <= request_valid;
      access_shared  <= request_shared;
      count_valid    <= access_valid;
      count_shared   <= access_shared;
    end
  end

  always_ff @(posedge clk) begin
    request_slot   <= drop_slot;
    request_fanout <= host_free_fanout;
    access_slot    <= request_slot;
    access_fanout  <= request_fanout;
    count_slot     <= access_slot;
    count_fanout   <= access_fanout;
  end

  // Count reads of shared slots, written by the transmit side alone
  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(REFCOUNT_W),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
  ) u_reads (
    .clk(clk),
    .rst_n(rst_n),
    .write(count_write),
    .write_address(count_write_address),
    .write_data(count_write_value),
    .read(request_shared),
    .read_address(request_slot),
    .read_data(count_data)
  );

  // Kind of the slot that may be released
  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(1 + CLASS_W),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
  ) u_kind (
    .clk(clk),
    .rst_n(rst_n),
    .write(cell_write),
    .write_address(cell_slot),
    .write_data({cell_multicast, cell_class}),
    .read(request_valid),
    .read_address(request_slot),
    .read_data(kind_data)
  );

  // Add this read, forwarding the two writes that the table read missed; the last reader writes zero
  always_comb begin
    count_current = count_data;
    if (earlier_valid && (earlier_slot == count_slot)) count_current = earlier_value;
    if (writeback_valid && (writeback_slot == count_slot)) count_current = writeback_value;
  end

  assign count_next          = count_current + 1'b1;
  assign last_reader         = !count_shared || (count_next == count_fanout);

  assign count_write         = init_active || (count_valid && count_shared);
  assign count_write_address = init_active ? init_index : count_slot;
  assign count_write_value   = (init_active || last_reader) ? '0 : count_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writeback_valid   <= 1'b0;
      writeback_slot    <= '0;
      writeback_value   <= '0;
      earlier_valid     <= 1'b0;
      earlier_slot      <= '0;
      earlier_value     <= '0;
      release_valid     <= 1'b0;
      release_slot      <= '0;
      release_multicast <= 1'b0;
      release_class     <= '0;
    end else begin
      writeback_valid   <= count_valid && count_shared;
      writeback_slot    <= count_slot;
      writeback_value   <= count_write_value;
      earlier_valid     <= writeback_valid;
      earlier_slot      <= writeback_slot;
      earlier_value     <= writeback_value;
      release_valid     <= count_valid && last_reader;
      release_slot      <= count_slot;
      release_multicast <= kind_data[CLASS_W];
      release_class     <= kind_data[CLASS_W-1:0];
    end
  end

endmodule

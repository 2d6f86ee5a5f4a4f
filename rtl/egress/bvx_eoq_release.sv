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

  // Reference count set at admission
  input logic                  reference_write,
  input logic [   ESLOT_W-1:0] reference_slot,
  input logic [REFCOUNT_W-1:0] reference_count,

  // One reference dropped by the host side
  input logic               host_free_valid,
  input logic [ESLOT_W-1:0] host_free_slot,

  // Chain dropped by reassembly
  input  logic                  chain_valid,
  output logic                  chain_ready,
  input  logic [   ESLOT_W-1:0] chain_head,
  input  logic [CELL_INDEX_W:0] chain_cells,

  // Slot back to the free list
  output logic               release_valid,
  output logic [ESLOT_W-1:0] release_slot
);

  logic                  init_active;
  logic [   ESLOT_W-1:0] init_index;

  logic                  walk_active;
  logic                  walk_from_ram;
  logic [   ESLOT_W-1:0] walk_slot;
  logic [CELL_INDEX_W:0] walk_left;
  logic [   ESLOT_W-1:0] walk_current;
  logic                  walk_step;
  logic                  walk_read;
  logic [   ESLOT_W-1:0] next_data;

  logic                  drop_valid;
  logic [   ESLOT_W-1:0] drop_slot;
  logic                  count_valid;
  logic [   ESLOT_W-1:0] count_slot;
  logic [REFCOUNT_W-1:0] granted_data;
  logic [REFCOUNT_W-1:0] released_data;
  logic [REFCOUNT_W-1:0] released_current;
  logic [REFCOUNT_W-1:0] released_next;
  logic                  last_reference;
  logic                  writeback_valid;
  logic [   ESLOT_W-1:0] writeback_slot;
  logic [REFCOUNT_W-1:0] writeback_value;
  logic                  released_write;
  logic [   ESLOT_W-1:0] released_address;
  logic [REFCOUNT_W-1:0] released_value;

  // Clear released counts after reset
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

  // Mirror chain links for the walker
  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1)
  ) u_walk_next (
    .clk(clk),
    .rst_n(rst_n),
    .write(link_valid),
    .write_address(link_from),
    .write_data(link_to),
    .read(walk_read),
    .read_address(walk_current),
    .read_data(next_data)
  );

  // Take a chain while idle or as the last slot of the current one steps
  assign chain_ready = enable && (!walk_active || (walk_step && !walk_read));
  assign walk_current = walk_from_ram ? next_data : walk_slot;

  // Step one slot per cycle, yielding to host frees
  assign walk_step = walk_active && !host_free_valid;
  assign walk_read = walk_step && (walk_left > (CELL_INDEX_W + 1)'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active   <= 1'b0;
      walk_from_ram <= 1'b0;
      walk_slot     <= '0;
      walk_left     <= '0;
    end else if (chain_valid && chain_ready) begin
      walk_active   <= 1'b1;
      walk_from_ram <= 1'b0;
      walk_slot     <= chain_head;
      walk_left     <= chain_cells;
    end else if (walk_active) begin
      if (walk_step) begin
        walk_from_ram <= walk_read;
        walk_left     <= walk_left - 1'b1;
        if (!walk_read) walk_active <= 1'b0;
      end else begin
        walk_slot     <= walk_current;
        walk_from_ram <= 1'b0;
      end
    end
  end

  // Merge host frees ahead of the walker
  assign drop_valid = host_free_valid || walk_step;
  assign drop_slot  = host_free_valid ? host_free_slot : walk_current;

  // Reference counts
  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(REFCOUNT_W),
    .READ_LATENCY(1)
  ) u_granted (
    .clk(clk),
    .rst_n(rst_n),
    .write(reference_write),
    .write_address(reference_slot),
    .write_data(reference_count),
    .read(drop_valid),
    .read_address(drop_slot),
    .read_data(granted_data)
  );

  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(REFCOUNT_W),
    .READ_LATENCY(1)
  ) u_released (
    .clk(clk),
    .rst_n(rst_n),
    .write(released_write),
    .write_address(released_address),
    .write_data(released_value),
    .read(drop_valid),
    .read_address(drop_slot),
    .read_data(released_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_valid <= 1'b0;
      count_slot  <= '0;
    end else begin
      count_valid <= drop_valid;
      count_slot  <= drop_slot;
    end
  end

  // Count the dropped reference, forwarding the previous write
  assign released_current = (writeback_valid && (writeback_slot == count_slot)) ? writeback_value : released_data;
  assign released_next    = released_current + 1'b1;
  assign last_reference   = (released_next == granted_data);

  assign released_write   = init_active || count_valid;
  assign released_address = init_active ? init_index : count_slot;
  assign released_value   = (init_active || last_reference) ? '0 : released_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writeback_valid <= 1'b0;
      writeback_slot  <= '0;
      writeback_value <= '0;
      release_valid   <= 1'b0;
      release_slot    <= '0;
    end else begin
      writeback_valid <= count_valid;
      writeback_slot  <= count_slot;
      writeback_value <= released_value;
      release_valid   <= count_valid && last_reference;
      release_slot    <= count_slot;
    end
  end

endmodule

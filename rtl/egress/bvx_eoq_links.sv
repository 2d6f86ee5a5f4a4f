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

  // Successor of a slot, answered two cycles later
  input  logic               next_read,
  input  logic [ESLOT_W-1:0] next_slot,
  output logic [ESLOT_W-1:0] next_data,

  // Slot two cells further on, answered two cycles later
  input  logic               skip_read,
  input  logic [ESLOT_W-1:0] skip_slot,
  output logic [ESLOT_W-1:0] skip_data,

  // Slot three cells further on, answered two cycles later
  input  logic               third_read,
  input  logic [ESLOT_W-1:0] third_slot,
  output logic [ESLOT_W-1:0] third_data
);

  // The two cells before a slot, the older one valid only past the second cell of the packet
  typedef struct packed {
    logic [ESLOT_W-1:0] one_back;
    logic [ESLOT_W-1:0] two_back;
    logic               deep;
  } back_t;

  logic               link_write;
  logic [ESLOT_W-1:0] link_source;
  logic [ESLOT_W-1:0] link_target;
  logic [        1:0] pair_valid;
  logic [ESLOT_W-1:0] pair_from   [2];
  logic [ESLOT_W-1:0] pair_to     [2];
  back_t              back_data;
  logic               first_data;
  back_t              source_back;
  back_t              target_back;
  logic [        1:0] recent_valid;
  logic [ESLOT_W-1:0] recent_to   [2];
  back_t              recent_back [2];
  logic               skip_write;
  logic [ESLOT_W-1:0] skip_write_address;
  logic [ESLOT_W-1:0] skip_write_data;
  logic               third_write;
  logic [ESLOT_W-1:0] third_write_address;
  logic [ESLOT_W-1:0] third_write_data;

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
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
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

  // Cells before each slot and first-cell flag, to find the cells two and three back
  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH($bits(back_t)),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
  ) u_back (
    .clk(clk),
    .rst_n(rst_n),
    .write(pair_valid[1]),
    .write_address(pair_to[1]),
    .write_data(target_back),
    .read(link_write),
    .read_address(link_source),
    .read_data(back_data)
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
    pair_from[0] <= link_source;
    pair_to[0]   <= link_target;
    pair_from[1] <= pair_from[0];
    pair_to[1]   <= pair_to[0];
  end

  // Take the entry of the source from the two links whose writes the read missed, newest first
  always_comb begin
    source_back = back_data;
    if (recent_valid[1] && (recent_to[1] == pair_from[1])) source_back = recent_back[1];
    if (recent_valid[0] && (recent_to[0] == pair_from[1])) source_back = recent_back[0];
  end

  assign target_back = '{one_back: pair_from[1], two_back: source_back.one_back, deep: !first_data};

  always_ff @(posedge clk) begin
    if (!rst_n) recent_valid <= '0;
    else recent_valid <= {recent_valid[0], pair_valid[1]};
  end

  always_ff @(posedge clk) begin
    recent_to[0]   <= pair_to[1];
    recent_back[0] <= target_back;
    recent_to[1]   <= recent_to[0];
    recent_back[1] <= recent_back[0];
  end

  // Register the cells two and three back before they address the skip tables, since they come from a RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_write  <= 1'b0;
      third_write <= 1'b0;
    end else begin
      skip_write  <= pair_valid[1] && !first_data;
      third_write <= pair_valid[1] && !first_data && source_back.deep;
    end
  end

  always_ff @(posedge clk) begin
    skip_write_address  <= source_back.one_back;
    skip_write_data     <= pair_to[1];
    third_write_address <= source_back.two_back;
    third_write_data    <= pair_to[1];
  end

  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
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

  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
  ) u_third (
    .clk(clk),
    .rst_n(rst_n),
    .write(third_write),
    .write_address(third_write_address),
    .write_data(third_write_data),
    .read(third_read),
    .read_address(third_slot),
    .read_data(third_data)
  );

endmodule

// Reorder window and descriptor reads

module bvx_ero_output
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Releases from the engine and probes from the search
    input  logic                   release_valid,
    input  logic   [CONTEXT_W-1:0] release_context,
    input  logic   [    SEQ_W-1:0] release_seq,
    output logic                   token_space,
    input  logic                   probe_valid,
    input  token_t                 probe,
    output logic                   probe_space,

    // Room behind reassembly
    input logic cell_space,

    // Window and descriptor reads
    output logic                            window_read,
    output logic        [WINDOW_ADDR_W-1:0] window_read_address,
    input  logic        [      ESLOT_W-1:0] window_data,
    output logic                            descriptor_read,
    output logic        [      ESLOT_W-1:0] descriptor_read_address,
    input  descriptor_t                     descriptor_data,

    // Results
    output logic          cell_valid,
    output release_cell_t released_cell,
    output completion_t   probe_done
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  token_t               release_token;
  logic                 release_queue_valid;
  logic                 release_queue_ready;
  token_t               release_queue_head;
  logic                 probe_in_ready;
  logic                 probe_queue_valid;
  logic                 probe_queue_ready;
  token_t               probe_queue_head;
  logic   [COUNT_W-1:0] probe_queue_count;

  logic                 take;
  token_t               taken;
  logic                 stage1_valid;
  token_t               stage1_token;
  logic                 stage2_valid;

  // The sequence number is spent on the window read
  // verilator lint_off UNUSEDSIGNAL
  token_t               stage2_token;
  // verilator lint_on UNUSEDSIGNAL
  logic   [ESLOT_W-1:0] stage2_slot;

  always_comb begin
    release_token.probe      = 1'b0;
    release_token.context_id = release_context;
    release_token.seq        = release_seq;
    release_token.offset     = '0;
  end

  // Queue releases and probes
  bvx_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(token_t))
  ) u_release_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(release_valid),
      .in_ready(token_space),
      .in_data(release_token),
      .out_valid(release_queue_valid),
      .out_ready(release_queue_ready),
      .out_data(release_queue_head),
      // Room comes from in_ready
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  bvx_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(token_t))
  ) u_probe_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(probe_valid),
      .in_ready(probe_in_ready),
      .in_data(probe),
      .out_valid(probe_queue_valid),
      .out_ready(probe_queue_ready),
      .out_data(probe_queue_head),
      .count(probe_queue_count)
  );

  // Keep room for the pushes already decided
  assign probe_space         = probe_queue_count < COUNT_W'(DEPTH - 2);

  // Serve probes first, since each one stands for a whole context
  assign probe_queue_ready   = 1'b1;
  assign release_queue_ready = !probe_queue_valid && cell_space;
  assign take                = probe_queue_valid || (release_queue_valid && cell_space);
  assign taken               = probe_queue_valid ? probe_queue_head : release_queue_head;

  assign window_read         = take;
  assign window_read_address = {taken.context_id, taken.seq[WINDOW_W-1:0]};

  // Follow the slot to its descriptor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= take;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take) stage1_token <= taken;
    if (stage1_valid) begin
      stage2_token <= stage1_token;
      stage2_slot  <= window_data;
    end
  end

  assign descriptor_read         = stage1_valid;
  assign descriptor_read_address = window_data;

  // Hand cells to reassembly and heads to the context table
  always_comb begin
    cell_valid                = stage2_valid && !stage2_token.probe;
    released_cell.slot        = stage2_slot;
    released_cell.src_adapter = stage2_token.context_id;
    released_cell.dst_lane    = descriptor_data.dst_lane;
    released_cell.tclass      = descriptor_data.tclass;
    released_cell.multicast   = descriptor_data.multicast;
    released_cell.mc_group    = descriptor_data.mc_group;
    released_cell.packet_seq  = descriptor_data.packet_seq;
    released_cell.cell_index  = descriptor_data.cell_index;
    released_cell.first       = descriptor_data.first;
    released_cell.last        = descriptor_data.last;
    released_cell.length      = descriptor_data.length;

    probe_done.valid          = stage2_valid && stage2_token.probe;
    probe_done.context_id     = stage2_token.context_id;
    probe_done.found          = 1'b1;
    probe_done.offset         = stage2_token.offset;
    probe_done.arrival_time   = descriptor_data.arrival_time;
  end

endmodule

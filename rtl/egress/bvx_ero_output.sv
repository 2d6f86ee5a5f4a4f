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
    input  logic   [ WINDOW_W-1:0] release_index,
    input  logic                   release_bank,
    input  logic                   release_flushed,
    output logic                   release_space,
    input  logic                   probe_valid,
    input  token_t                 probe,
    output logic                   probe_space,

    // Room behind reassembly
    input logic cell_space,

    // Window halves by sequence parity, each on two one-port banks
    output logic                   window_read        [WINDOW_HALVES],
    output logic [HALF_ADDR_W-1:0] window_read_address[WINDOW_HALVES],
    output logic                   window_read_bank   [WINDOW_HALVES],
    output logic                   write_bank         [WINDOW_HALVES],
    input  logic [    ESLOT_W-1:0] window_data        [WINDOW_HALVES],

    // Descriptor of a released cell and arrival time of a probed head
    output logic                      descriptor_read,
    output logic        [ESLOT_W-1:0] descriptor_read_address,
    input  descriptor_t               descriptor_data,
    output logic                      time_read,
    output logic        [ESLOT_W-1:0] time_read_address,
    input  logic        [ TIME_W-1:0] time_data,

    // Results
    output logic          cell_valid,
    output release_cell_t released_cell,
    output completion_t   probe_done
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic                   probe_claim;
  logic                   probe_in_ready;
  logic                   probe_queue_valid;
  logic                   probe_queue_ready;
  // Probes use only the fields of their path
  // verilator lint_off UNUSEDSIGNAL
  token_t                 probe_queue_head;
  // verilator lint_on UNUSEDSIGNAL
  logic   [  COUNT_W-1:0] probe_queue_count;

  logic                   release_half;
  logic                   probe_half;
  logic                   take_release;
  logic                   take_probe;

  // Release path
  logic                   release1_valid;
  logic                   release1_half;
  logic   [ADAPTER_W-1:0] release1_source;
  logic                   release1_flushed;
  logic                   release2_valid;
  logic   [ADAPTER_W-1:0] release2_source;
  logic                   release2_flushed;
  logic   [  ESLOT_W-1:0] release2_slot;

  // Probe path
  logic                   probe1_valid;
  logic                   probe1_half;
  logic   [CONTEXT_W-1:0] probe1_context;
  logic   [ WINDOW_W-1:0] probe1_offset;
  logic                   probe1_bank;
  logic                   probe2_valid;
  logic   [CONTEXT_W-1:0] probe2_context;
  logic   [ WINDOW_W-1:0] probe2_offset;
  logic                   probe2_bank;

  // Queue probes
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

  // Keep room for the three search stages and the pop being decided
  assign probe_space = probe_queue_count < COUNT_W'(DEPTH - 4);

  // Read the window in the release cycle, before a later arrival can reuse the entry, and let a
  // probe use the other half. A probe that had to wait claims the next cycle from the engine.
  assign release_half = release_index[0];
  assign probe_half = probe_queue_head.seq[0];
  assign take_release = release_valid;
  assign take_probe = probe_queue_valid && !(take_release && probe_half == release_half);
  assign probe_queue_ready = take_probe;
  assign release_space = cell_space && !probe_claim;

  always_ff @(posedge clk) begin
    if (!rst_n) probe_claim <= 1'b0;
    else probe_claim <= probe_queue_valid && !take_probe;
  end

  // Steer each half's read to the bank that holds the entry, and an arrival to the other one
  for (genvar half = 0; half < WINDOW_HALVES; half++) begin : g_half
    always_comb begin
      window_read[half] = 1'b0;
      window_read_address[half] = {release_context, release_index[WINDOW_W-1:1]};
      window_read_bank[half] = release_bank;
      if (take_release && release_half == 1'(half)) window_read[half] = 1'b1;
      if (take_probe && probe_half == 1'(half)) begin
        window_read[half] = 1'b1;
        window_read_address[half] = {
          probe_queue_head.context_id, probe_queue_head.seq[WINDOW_W-1:1]
        };
        window_read_bank[half] = probe_queue_head.bank;
      end
      write_bank[half] = window_read[half] && !window_read_bank[half];
    end
  end

  // Follow the slots to the descriptor and the arrival time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release1_valid <= 1'b0;
      release2_valid <= 1'b0;
      probe1_valid   <= 1'b0;
      probe2_valid   <= 1'b0;
    end else begin
      release1_valid <= take_release;
      release2_valid <= release1_valid;
      probe1_valid   <= take_probe;
      probe2_valid   <= probe1_valid;
    end
  end

  always_ff @(posedge clk) begin
    release1_half   <= release_half;
    release1_source <= release_context[ADAPTER_W-1:0];
    release2_source <= release1_source;
    release1_flushed <= release_flushed;
    release2_flushed <= release1_flushed;
    release2_slot   <= window_data[release1_half];
    probe1_half     <= probe_half;
    probe1_context  <= probe_queue_head.context_id;
    probe1_offset   <= probe_queue_head.offset;
    probe1_bank     <= probe_queue_head.bank;
    probe2_context  <= probe1_context;
    probe2_offset   <= probe1_offset;
    probe2_bank     <= probe1_bank;
  end

  assign descriptor_read         = release1_valid;
  assign descriptor_read_address = window_data[release1_half];
  assign time_read               = probe1_valid;
  assign time_read_address       = window_data[probe1_half];

  // Hand cells to reassembly and heads to the context table
  always_comb begin
    cell_valid                = release2_valid;
    released_cell.flushed     = release2_flushed;
    released_cell.slot        = release2_slot;
    released_cell.src_adapter = release2_source;
    released_cell.dst_lane    = descriptor_data.dst_lane;
    released_cell.tclass      = descriptor_data.tclass;
    released_cell.multicast   = descriptor_data.multicast;
    released_cell.mc_group    = descriptor_data.mc_group;
    released_cell.packet_seq  = descriptor_data.packet_seq;
    released_cell.cell_index  = descriptor_data.cell_index;
    released_cell.first       = descriptor_data.first;
    released_cell.last        = descriptor_data.last;
    released_cell.length      = descriptor_data.length;

    probe_done.valid          = probe2_valid;
    probe_done.context_id     = probe2_context;
    probe_done.found          = 1'b1;
    probe_done.offset         = probe2_offset;
    probe_done.arrival_time   = time_data;
    probe_done.bank           = probe2_bank;
  end

endmodule

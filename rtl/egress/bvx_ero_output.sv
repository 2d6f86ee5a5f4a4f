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
    output logic [WINDOW_HALVES-1:0] release_space,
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
  logic                   probe_waited;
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

  // Release path, one register per stage: window access, window data, descriptor access,
  // descriptor data
  typedef struct packed {
    logic                 half;
    logic [ADAPTER_W-1:0] source;
    logic                 flushed;
    logic [ESLOT_W-1:0]   slot;
  } release_stage_t;

  // The last stage leaves its half unused, and the first stages their slot
  // verilator lint_off UNUSEDSIGNAL
  logic           [4:0] release_valid_q;
  release_stage_t [4:0] release_q;
  // verilator lint_on UNUSEDSIGNAL

  // Probe path, staged the same way
  typedef struct packed {
    logic                 half;
    logic [CONTEXT_W-1:0] context_id;
    logic [WINDOW_W-1:0]  offset;
    logic                 bank;
    logic [ESLOT_W-1:0]   slot;
  } probe_stage_t;

  // verilator lint_off UNUSEDSIGNAL
  logic           [4:0] probe_valid_q;
  probe_stage_t   [4:0] probe_q;
  // verilator lint_on UNUSEDSIGNAL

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

  // Keep room for the four search stages and the pop being decided
  assign probe_space = probe_queue_count < COUNT_W'(DEPTH - 5);

  // Read the window in the release cycle, before a later arrival can reuse the entry, and let a
  // probe use the other half. A probe that had to wait twice claims its half in the next cycle.
  // A burst alternates the halves, so a probe rarely waits twice, and the new burst after a gap
  // is not held back by a probe that waited only for the last release of the old one.
  assign release_half = release_index[0];
  assign probe_half = probe_queue_head.seq[0];
  assign take_release = release_valid;
  assign take_probe = probe_queue_valid && !(take_release && probe_half == release_half);
  assign probe_queue_ready = take_probe;

  // Hold back only a release on the half of the waiting probe
  assign release_space[0] = cell_space && !(probe_claim && !probe_half);
  assign release_space[1] = cell_space && !(probe_claim && probe_half);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_waited <= 1'b0;
      probe_claim  <= 1'b0;
    end else begin
      probe_waited <= probe_queue_valid && !take_probe;
      probe_claim  <= probe_queue_valid && !take_probe && probe_waited;
    end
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

  // Follow the slots to the descriptor and the arrival time. The window data is registered
  // before it addresses the descriptor and time tables, since both sit on macros as well.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= '0;
      probe_valid_q   <= '0;
    end else begin
      release_valid_q <= {release_valid_q[3:0], take_release};
      probe_valid_q   <= {probe_valid_q[3:0], take_probe};
    end
  end

  always_ff @(posedge clk) begin
    release_q[0].half    <= release_half;
    release_q[0].source  <= release_context[ADAPTER_W-1:0];
    release_q[0].flushed <= release_flushed;
    release_q[0].slot    <= '0;
    release_q[1]         <= release_q[0];
    release_q[2]         <= release_q[1];
    release_q[2].slot    <= window_data[release_q[1].half];
    release_q[3]         <= release_q[2];
    release_q[4]         <= release_q[3];

    probe_q[0].half       <= probe_half;
    probe_q[0].context_id <= probe_queue_head.context_id;
    probe_q[0].offset     <= probe_queue_head.offset;
    probe_q[0].bank       <= probe_queue_head.bank;
    probe_q[0].slot       <= '0;
    probe_q[1]            <= probe_q[0];
    probe_q[2]            <= probe_q[1];
    probe_q[2].slot       <= window_data[probe_q[1].half];
    probe_q[3]            <= probe_q[2];
    probe_q[4]            <= probe_q[3];
  end

  assign descriptor_read         = release_valid_q[2];
  assign descriptor_read_address = release_q[2].slot;
  assign time_read               = probe_valid_q[2];
  assign time_read_address       = probe_q[2].slot;

  // Hand cells to reassembly and heads to the context table
  always_comb begin
    cell_valid                = release_valid_q[4];
    released_cell.flushed     = release_q[4].flushed;
    released_cell.slot        = release_q[4].slot;
    released_cell.src_adapter = release_q[4].source;
    released_cell.dst_lane    = descriptor_data.dst_lane;
    released_cell.tclass      = descriptor_data.tclass;
    released_cell.multicast   = descriptor_data.multicast;
    released_cell.mc_group    = descriptor_data.mc_group;
    released_cell.packet_seq  = descriptor_data.packet_seq;
    released_cell.cell_index  = descriptor_data.cell_index;
    released_cell.first       = descriptor_data.first;
    released_cell.last        = descriptor_data.last;
    released_cell.length      = descriptor_data.length;

    probe_done.valid          = probe_valid_q[4];
    probe_done.context_id     = probe_q[4].context_id;
    probe_done.found          = 1'b1;
    probe_done.offset         = probe_q[4].offset;
    probe_done.arrival_time   = time_data;
    probe_done.bank           = probe_q[4].bank;
  end

endmodule

// Reorder head search

module bvx_ero_search
  import bvx_pkg::*;
  import bvx_ero_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Burst ends from the release engine
    input  logic     handoff_valid,
    input  handoff_t handoff,
    output logic     handoff_space,

    // Context summaries
    input word_t summary[NUM_CONTEXTS],

    // Bitmap copies read by the search
    output logic                      bitmap_read,
    output logic  [BITMAP_ADDR_W-1:0] bitmap_read_address,
    input  word_t                     arrived_data,
    input  word_t                     released_data,

    // Bitmap writes this cycle
    input logic                      arrived_write,
    input logic  [BITMAP_ADDR_W-1:0] arrived_write_address,
    input word_t                     arrived_write_data,
    input logic                      released_write,
    input logic  [BITMAP_ADDR_W-1:0] released_write_address,
    input word_t                     released_write_data,

    // Results
    input  logic        probe_space,
    output logic        probe_valid,
    output token_t      probe,
    output completion_t empty_done
);

  localparam int unsigned QUEUE_DEPTH = 4;

  logic                         queue_valid;
  logic                         queue_ready;
  handoff_t                     queue_head;

  word_t                        rotated;
  word_t                        considered;
  logic     [ WORD_INDEX_W-1:0] span;
  logic     [ WORD_INDEX_W-1:0] found_word;
  logic                         need_read;
  logic                         from_low;

  logic                         stage_valid;

  // The first word searched is spent by the second stage
  // verilator lint_off UNUSEDSIGNAL
  handoff_t                     stage_handoff;
  // verilator lint_on UNUSEDSIGNAL
  logic                         stage_read;
  logic                         stage_low;
  logic     [ WORD_INDEX_W-1:0] stage_word;
  logic                         arrived_last_valid;
  logic     [BITMAP_ADDR_W-1:0] arrived_last_address;
  word_t                        arrived_last_data;
  logic                         released_last_valid;
  logic     [BITMAP_ADDR_W-1:0] released_last_address;
  word_t                        released_last_data;
  word_t                        arrived_word;
  word_t                        released_word;
  word_t                        result_word;
  logic     [     WINDOW_W-1:0] result_index;
  logic     [     WINDOW_W-1:0] result_offset;
  logic                         result_found;

  // Queue burst ends
  bvx_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(handoff_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(handoff_valid),
      .in_ready(handoff_space),
      .in_data(handoff),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data(queue_head),
      // Room comes from in_ready
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign queue_ready = probe_space;

  // Choose the first busy word after the loaded ones
  always_comb begin
    rotated    = (summary[queue_head.context_id] >> queue_head.first_word)
                 | (summary[queue_head.context_id] << (WORD_INDEX_W + 1)'(WORDS - 32'(queue_head.first_word)));
    span = queue_head.position[WINDOW_W-1:BIT_W] - queue_head.first_word;
    considered = rotated & ((word_t'(1) << span) - 1'b1);
    found_word = queue_head.first_word + first_set(considered);
    need_read = !queue_head.found && considered != '0;
    from_low = !queue_head.found && considered == '0 && queue_head.low_bits != '0;
  end

  assign bitmap_read = queue_valid && queue_ready && need_read;
  assign bitmap_read_address = {queue_head.context_id, found_word};

  // Register the search step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid         <= 1'b0;
      arrived_last_valid  <= 1'b0;
      released_last_valid <= 1'b0;
    end else begin
      stage_valid         <= queue_valid && queue_ready;
      arrived_last_valid  <= arrived_write;
      released_last_valid <= released_write;
    end
  end

  always_ff @(posedge clk) begin
    stage_handoff         <= queue_head;
    stage_read            <= need_read;
    stage_low             <= from_low;
    stage_word            <= need_read ? found_word : queue_head.position[WINDOW_W-1:BIT_W];
    arrived_last_address  <= arrived_write_address;
    arrived_last_data     <= arrived_write_data;
    released_last_address <= released_write_address;
    released_last_data    <= released_write_data;
  end

  // Take the lowest cell of the word read
  always_comb begin
    arrived_word  = arrived_data;
    released_word = released_data;
    if (arrived_last_valid && arrived_last_address == {stage_handoff.context_id, stage_word}) begin
      arrived_word = arrived_last_data;
    end
    if (released_last_valid && released_last_address == {stage_handoff.context_id, stage_word}) begin
      released_word = released_last_data;
    end
    result_word = stage_low ? stage_handoff.low_bits : arrived_word ^ released_word;
    result_index = {stage_word, first_set(result_word)};
    result_found = stage_handoff.found || stage_read || stage_low;
    result_offset = stage_handoff.found ? stage_handoff.offset
                                        : result_index - stage_handoff.position[WINDOW_W-1:0];
  end

  // Probe the head found, or report an empty context
  always_comb begin
    probe_valid             = stage_valid && result_found;
    probe.probe             = 1'b1;
    probe.context_id        = stage_handoff.context_id;
    probe.offset            = result_offset;
    probe.seq               = stage_handoff.position + SEQ_W'(result_offset);

    empty_done.valid        = stage_valid && !result_found;
    empty_done.context_id   = stage_handoff.context_id;
    empty_done.found        = 1'b0;
    empty_done.offset       = '0;
    empty_done.arrival_time = '0;
  end

endmodule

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
    output logic                              bitmap_read,
    output logic          [BITMAP_ADDR_W-1:0] bitmap_read_address,
    input  arrival_word_t                     arrived_data,
    input  word_t                             released_data,

    // Bitmap writes this cycle
    input logic                              arrived_write,
    input logic          [BITMAP_ADDR_W-1:0] arrived_write_address,
    input arrival_word_t                     arrived_write_data,
    input logic                              released_write,
    input logic          [BITMAP_ADDR_W-1:0] released_write_address,
    input word_t                             released_write_data,

    // Results
    input  logic        probe_space,
    output logic        probe_valid,
    output token_t      probe,
    output completion_t empty_done
);

  localparam int unsigned QUEUE_DEPTH = 4;

  logic                              queue_valid;
  logic                              queue_ready;
  handoff_t                          queue_head;

  // Summary stage
  logic                              summary_valid;
  handoff_t                          summary_handoff;
  word_t                             summary_word;

  // Word choice stage
  word_t                             rotated;
  word_t                             considered;
  logic          [ WORD_INDEX_W-1:0] span;
  logic          [ WORD_INDEX_W-1:0] found_word;
  // Windows of fewer than 32 words leave the top bits unused
  // verilator lint_off UNUSEDSIGNAL
  logic          [        BIT_W-1:0] found_offset;
  // verilator lint_on UNUSEDSIGNAL
  logic                              need_read;
  logic                              from_low;
  logic                              read_valid;
  handoff_t                          read_handoff;
  logic                              read_needed;
  logic                              read_low;
  logic          [ WORD_INDEX_W-1:0] read_word;

  // Wait stage, while the word is in the pin flops
  logic                              wait_valid;
  handoff_t                          wait_handoff;
  logic                              wait_read;
  logic                              wait_low;
  logic          [ WORD_INDEX_W-1:0] wait_word;

  // Result stage
  logic                              stage_valid;

  // The burst end fields left are spent by the earlier stages
  // verilator lint_off UNUSEDSIGNAL
  handoff_t                          stage_handoff;
  // verilator lint_on UNUSEDSIGNAL
  logic                              stage_read;
  logic                              stage_low;
  logic          [ WORD_INDEX_W-1:0] stage_word;
  logic                              arrived_last_valid;
  logic          [BITMAP_ADDR_W-1:0] arrived_last_address;
  arrival_word_t                     arrived_last_data;
  logic                              released_last_valid;
  logic          [BITMAP_ADDR_W-1:0] released_last_address;
  word_t                             released_last_data;
  logic                              arrived_older_valid;
  logic          [BITMAP_ADDR_W-1:0] arrived_older_address;
  arrival_word_t                     arrived_older_data;
  logic                              released_older_valid;
  logic          [BITMAP_ADDR_W-1:0] released_older_address;
  word_t                             released_older_data;
  arrival_word_t                     arrived_word;
  word_t                             released_word;
  word_t                             result_word;
  logic          [        BIT_W-1:0] result_bit;
  logic          [     WINDOW_W-1:0] result_index;
  logic          [     WINDOW_W-1:0] result_offset;
  logic                              result_found;
  logic                              result_bank;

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

  // Register the summary of the context, which no release changes while it is searched
  always_ff @(posedge clk) begin
    if (!rst_n) summary_valid <= 1'b0;
    else summary_valid <= queue_valid && queue_ready;
  end

  always_ff @(posedge clk) begin
    summary_handoff <= queue_head;
    summary_word    <= summary[queue_head.context_id];
  end

  // Choose the first busy word after the loaded ones
  always_comb begin
    rotated    = (summary_word >> summary_handoff.first_word)
                 | (summary_word << (WORD_INDEX_W + 1)'(WORDS - 32'(summary_handoff.first_word)));
    span = summary_handoff.position[WINDOW_W-1:BIT_W] - summary_handoff.first_word;
    considered = rotated & ((word_t'(1) << span) - 1'b1);
    found_offset = first_set(considered);
    found_word = summary_handoff.first_word + found_offset[WORD_INDEX_W-1:0];
    need_read = !summary_handoff.found && considered != '0;
    from_low = !summary_handoff.found && considered == '0 && summary_handoff.low_bits != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_valid <= 1'b0;
    else read_valid <= summary_valid;
  end

  always_ff @(posedge clk) begin
    read_handoff <= summary_handoff;
    read_needed  <= need_read;
    read_low     <= from_low;
    read_word    <= need_read ? found_word : summary_handoff.position[WINDOW_W-1:BIT_W];
  end

  // Read the chosen word from registers
  assign bitmap_read = read_valid && read_needed;
  assign bitmap_read_address = {read_handoff.context_id, read_word};

  // Wait for the read data, keeping the bitmap writes of both cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_valid           <= 1'b0;
      stage_valid          <= 1'b0;
      arrived_last_valid   <= 1'b0;
      released_last_valid  <= 1'b0;
      arrived_older_valid  <= 1'b0;
      released_older_valid <= 1'b0;
    end else begin
      wait_valid           <= read_valid;
      stage_valid          <= wait_valid;
      arrived_last_valid   <= arrived_write;
      released_last_valid  <= released_write;
      arrived_older_valid  <= arrived_last_valid;
      released_older_valid <= released_last_valid;
    end
  end

  always_ff @(posedge clk) begin
    wait_handoff           <= read_handoff;
    wait_read              <= read_needed;
    wait_low               <= read_low;
    wait_word              <= read_word;
    stage_handoff          <= wait_handoff;
    stage_read             <= wait_read;
    stage_low              <= wait_low;
    stage_word             <= wait_word;
    arrived_last_address   <= arrived_write_address;
    arrived_last_data      <= arrived_write_data;
    released_last_address  <= released_write_address;
    released_last_data     <= released_write_data;
    arrived_older_address  <= arrived_last_address;
    arrived_older_data     <= arrived_last_data;
    released_older_address <= released_last_address;
    released_older_data    <= released_last_data;
  end

  // Take the lowest cell of the word read, with the newer write last
  always_comb begin
    arrived_word  = arrived_data;
    released_word = released_data;
    if (arrived_older_valid && arrived_older_address == {stage_handoff.context_id, stage_word}) begin
      arrived_word = arrived_older_data;
    end
    if (released_older_valid && released_older_address == {stage_handoff.context_id, stage_word}) begin
      released_word = released_older_data;
    end
    if (arrived_last_valid && arrived_last_address == {stage_handoff.context_id, stage_word}) begin
      arrived_word = arrived_last_data;
    end
    if (released_last_valid && released_last_address == {stage_handoff.context_id, stage_word}) begin
      released_word = released_last_data;
    end
    result_word = stage_low ? stage_handoff.low_bits : arrived_word.arrived ^ released_word;
    result_bit = first_set(result_word);
    result_index = {stage_word, result_bit};
    result_found = stage_handoff.found || stage_read || stage_low;
    result_offset = stage_handoff.found ? stage_handoff.offset
                                        : result_index - stage_handoff.position[WINDOW_W-1:0];
    result_bank   = stage_handoff.found ? stage_handoff.found_bank
                    : stage_low ? stage_handoff.low_live[result_bit] : arrived_word.live[result_bit];
  end

  // Probe the head found, or report an empty context
  always_comb begin
    probe_valid             = stage_valid && result_found;
    probe.probe             = 1'b1;
    probe.context_id        = stage_handoff.context_id;
    probe.offset            = result_offset;
    probe.seq               = stage_handoff.position + SEQ_W'(result_offset);
    probe.bank              = result_bank;

    empty_done.valid        = stage_valid && !result_found;
    empty_done.context_id   = stage_handoff.context_id;
    empty_done.found        = 1'b0;
    empty_done.offset       = '0;
    empty_done.arrival_time = '0;
    empty_done.bank         = 1'b0;
  end

endmodule

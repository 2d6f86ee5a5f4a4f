// Reorder and reassembly definitions

package bvx_ero_pkg;

  import bvx_pkg::*;

  // Context and window sizes, unicast contexts first and then one multicast context per source
  localparam int unsigned NUM_CONTEXTS = 2 * NUM_ADAPTERS;
  localparam int unsigned CONTEXT_W = $clog2(NUM_CONTEXTS);
  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned BIT_W = $clog2(WORD_BITS);
  localparam int unsigned WORDS = REORDER_WINDOW / WORD_BITS;
  localparam int unsigned WORD_INDEX_W = $clog2(WORDS);
  localparam int unsigned BITMAP_DEPTH = NUM_CONTEXTS * WORDS;
  localparam int unsigned BITMAP_ADDR_W = CONTEXT_W + WORD_INDEX_W;
  localparam int unsigned WINDOW_DEPTH = NUM_CONTEXTS * REORDER_WINDOW;
  localparam int unsigned WINDOW_ADDR_W = CONTEXT_W + WINDOW_W;
  localparam int unsigned WINDOW_HALVES = 2;
  localparam int unsigned HALF_DEPTH = WINDOW_DEPTH / WINDOW_HALVES;
  localparam int unsigned HALF_ADDR_W = WINDOW_ADDR_W - 1;
  localparam int unsigned TIME_W = 24;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned REASM_TIME_W = 20;
  localparam int unsigned UNICAST_REASM = NUM_ADAPTERS * NUM_LANES * NUM_CLASSES;
  localparam int unsigned REASM_CONTEXTS = UNICAST_REASM + NUM_ADAPTERS * NUM_CLASSES;
  localparam int unsigned REASM_W = $clog2(REASM_CONTEXTS);

  // Cycles without a cell after which a multicast context rebases
  localparam int unsigned IDLE_REBASE = 16384;
  localparam int unsigned IDLE_W = $clog2(IDLE_REBASE + 1);

  typedef logic [WORD_BITS-1:0] word_t;

  // Per-source event counters, in register order
  localparam int unsigned SOURCE_LATE = 0;
  localparam int unsigned SOURCE_SKIPPED = 1;
  localparam int unsigned SOURCE_TIMED_OUT = 2;
  localparam int unsigned SOURCE_OVERRUN = 3;

  // Arrival table word with the window bank of each entry
  typedef struct packed {
    word_t live;
    word_t arrived;
  } arrival_word_t;

  // Context states
  typedef enum logic [1:0] {
    CONTEXT_IDLE   = 2'd0,
    CONTEXT_ACTIVE = 2'd1,
    CONTEXT_LOOKUP = 2'd2
  } context_state_e;

  // Lowest waiting cell of a context
  typedef struct packed {
    logic                valid;
    logic [WINDOW_W-1:0] offset;
    logic [TIME_W-1:0]   deadline;
    logic                expired;
    logic                bank;
  } head_t;

  // Cell descriptor per slot
  typedef struct packed {
    logic [LANE_W-1:0]       dst_lane;
    logic [CLASS_W-1:0]      tclass;
    logic                    multicast;
    logic [MCGROUP_W-1:0]    mc_group;
    logic [SEQ_W-1:0]        packet_seq;
    logic [CELL_INDEX_W-1:0] cell_index;
    logic                    first;
    logic                    last;
    logic [CELL_LEN_W-1:0]   length;
  } descriptor_t;

  // Arrival outcome toward the context table
  typedef struct packed {
    logic                    valid;
    logic [CONTEXT_W-1:0]    context_id;
    logic                    rebase;
    logic [SEQ_W-1:0]        rebase_seq;
    logic [WINDOW_W-1:0]     offset;
    logic [WORD_INDEX_W-1:0] word;
    logic                    bank;
    logic                    slide;
    logic [SEQ_W-1:0]        slide_target;
    logic [SEQ_W-1:0]        slide_distance;
  } arrival_update_t;

  // Burst end handed to the head search
  typedef struct packed {
    logic [CONTEXT_W-1:0]    context_id;
    logic [SEQ_W-1:0]        position;
    logic                    found;
    logic [WINDOW_W-1:0]     offset;
    logic                    found_bank;
    logic [WORD_INDEX_W-1:0] first_word;
    word_t                   low_bits;
    word_t                   low_live;
  } handoff_t;

  // Window read request, a release or a head probe
  typedef struct packed {
    logic                 probe;
    logic [CONTEXT_W-1:0] context_id;
    logic [SEQ_W-1:0]     seq;
    logic [WINDOW_W-1:0]  offset;
    logic                 bank;
  } token_t;

  // Head search result
  typedef struct packed {
    logic                 valid;
    logic [CONTEXT_W-1:0] context_id;
    logic                 found;
    logic [WINDOW_W-1:0]  offset;
    logic [TIME_W-1:0]    arrival_time;
    logic                 bank;
  } completion_t;

  // Released cell toward reassembly
  typedef struct packed {
    logic                    flushed;
    logic [ESLOT_W-1:0]      slot;
    logic [ADAPTER_W-1:0]    src_adapter;
    logic [LANE_W-1:0]       dst_lane;
    logic [CLASS_W-1:0]      tclass;
    logic                    multicast;
    logic [MCGROUP_W-1:0]    mc_group;
    logic [SEQ_W-1:0]        packet_seq;
    logic [CELL_INDEX_W-1:0] cell_index;
    logic                    first;
    logic                    last;
    logic [CELL_LEN_W-1:0]   length;
  } release_cell_t;

  // Lowest set bit of a word. Each bit is kept only when every bit below it is clear, and the
  // index is an OR tree over that one-hot word, because a loop of priority ifs maps to a chain
  // of muxes as deep as the word.
  function automatic logic [BIT_W-1:0] first_set(word_t value);
    word_t lowest;
    for (int index = 0; index < WORD_BITS; index++) begin
      lowest[index] = value[index] && ((value & ((word_t'(1) << index) - 1'b1)) == '0);
    end
    for (int index_bit = 0; index_bit < BIT_W; index_bit++) begin
      word_t select;
      for (int index = 0; index < WORD_BITS; index++) select[index] = 1'((index >> index_bit) & 1);
      first_set[index_bit] = |(lowest & select);
    end
  endfunction

  // Lowest set bit of 16 requests, built like first_set
  function automatic logic [3:0] first_set16(logic [15:0] value);
    logic [15:0] lowest;
    for (int index = 0; index < 16; index++) begin
      lowest[index] = value[index] && ((value & ((16'd1 << index) - 1'b1)) == '0);
    end
    for (int index_bit = 0; index_bit < 4; index_bit++) begin
      logic [15:0] select;
      for (int index = 0; index < 16; index++) select[index] = 1'((index >> index_bit) & 1);
      first_set16[index_bit] = |(lowest & select);
    end
  endfunction

  // Round-robin choice among requests at or above a pointer, both candidates found in parallel
  function automatic logic [4:0] round_robin(logic [15:0] request, logic [15:0] mask);
    logic [15:0] masked;
    masked = request & mask;
    round_robin = {request != '0, (masked != '0) ? first_set16(masked) : first_set16(request)};
  endfunction

  // Second lowest set bit of 16 requests. A bit is taken when exactly one request lies below
  // it, found with a prefix OR of the bits that have at least one request below.
  function automatic logic [3:0] second_set16(logic [15:0] value);
    logic [15:0] one_below;
    logic [15:0] two_below;
    logic [15:0] second;
    for (int index = 0; index < 16; index++) begin
      one_below[index] = (value & ((16'd1 << index) - 1'b1)) != '0;
    end
    for (int index = 0; index < 16; index++) begin
      two_below[index] = (value & one_below & ((16'd1 << index) - 1'b1)) != '0;
    end
    second = value & one_below & ~two_below;
    for (int index_bit = 0; index_bit < 4; index_bit++) begin
      logic [15:0] select;
      for (int index = 0; index < 16; index++) select[index] = 1'((index >> index_bit) & 1);
      second_set16[index_bit] = |(second & select);
    end
  endfunction

  // Round-robin choice after the first one, found beside it rather than after it. With two or
  // more requests at or above the pointer it is the second of those, with one it is the lowest
  // request below the pointer, and with none it is the second request overall.
  function automatic logic [4:0] round_robin_second(logic [15:0] request, logic [15:0] mask);
    logic [15:0] masked;
    logic        masked_many;
    logic [ 3:0] index;
    masked = request & mask;
    masked_many = (masked & (masked - 1'b1)) != '0;
    if (masked_many) index = second_set16(masked);
    else if (masked != '0) index = first_set16(request & ~mask);
    else index = second_set16(request);
    round_robin_second = {(request & (request - 1'b1)) != '0, index};
  endfunction

  // Whether the kept words of a burst vouch that no cell waits in the next positions, from bit
  // after on. The last position of the words is not vouched for. The mask comes from flops, so
  // only an AND and an OR tree follow the words.
  function automatic logic clear_below(logic [2*WORD_BITS-1:0] pair, logic wide,
                                       logic [BIT_W:0] after, logic [SEQ_W-1:0] distance);
    logic [    BIT_W+1:0] span;
    logic [    BIT_W+1:0] limit;
    logic [    BIT_W+2:0] stop;
    logic [2*WORD_BITS-1:0] mask;
    span = wide ? (BIT_W + 2)'(2 * WORD_BITS) : (BIT_W + 2)'(WORD_BITS);
    limit = (span > (BIT_W + 2)'(after)) ? span - (BIT_W + 2)'(after) - 1'b1 : '0;
    stop = (BIT_W + 3)'(after) + (BIT_W + 3)'(distance[BIT_W+1:0]);
    for (int position_index = 0; position_index < 2 * WORD_BITS; position_index++) begin
      mask[position_index] = (BIT_W + 3)'(position_index) >= (BIT_W + 3)'(after)
                             && (BIT_W + 3)'(position_index) < stop;
    end
    clear_below = distance <= SEQ_W'(limit) && (pair & mask) == '0;
  endfunction

endpackage

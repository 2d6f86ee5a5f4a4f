// Port context of the host transmit side

module bvx_eps_port
  import bvx_pkg::*;
#(
  parameter int unsigned PREFETCH_DEPTH = 3
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [  BANK_ID_W-1:0] last_bank,
  input logic [NUM_CLASSES-1:0] pause,

  // Packet prefetch
  input  logic           pop_issued,
  input  logic           packet_valid,
  input  egress_packet_t packet,
  output logic           prefetch_ready,

  // Waiting packet of a paused class to hand back
  output logic                giveback_request,
  output logic [EQUEUE_W-1:0] giveback_queue,
  output logic [ ESLOT_W-1:0] giveback_slot,
  input  logic                giveback_grant,

  // Next-pointer reads
  input  logic [ESLOT_W-1:0] next_data,
  output logic               need,
  output logic [ESLOT_W-1:0] need_slot,
  input  logic               need_grant,
  output logic               advance_read,
  output logic [ESLOT_W-1:0] advance_slot,
  output logic               start_read,
  output logic [ESLOT_W-1:0] start_slot,
  input  logic               start_grant,

  // Beat offered to the bus
  output logic                      beat_ready,
  input  logic                      issue,
  output logic      [  ESLOT_W-1:0] first_slot,
  output logic      [BANK_ID_W-1:0] first_bank,
  output logic                      second_valid,
  output logic      [  ESLOT_W-1:0] second_slot,
  output logic      [BANK_ID_W-1:0] second_bank,
  output logic      [          7:0] keep_bytes,
  output logic                      last,
  output htx_user_t                 user,

  // Slots finished by this beat
  output logic                free_first,
  output logic [ ESLOT_W-1:0] free_first_slot,
  output logic                free_second,
  output logic [ ESLOT_W-1:0] free_second_slot,
  output logic [EQUEUE_W-1:0] queue_id
);

  typedef enum logic [1:0] {
    NEXT_NONE,
    NEXT_NEED,
    NEXT_PENDING,
    NEXT_VALID
  } next_state_e;

  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned PREFETCH_INDEX_W = $clog2(PREFETCH_DEPTH);

  logic                                  pop_pending;
  logic           [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic           [  PREFETCH_DEPTH-1:0] waiting_valid;
  logic           [  PREFETCH_DEPTH-1:0] next_waiting_valid;
  egress_packet_t                        next_waiting       [PREFETCH_DEPTH];
  logic           [PREFETCH_INDEX_W-1:0] giveback_index;
  logic                                  giveback_waiting;
  logic                                  giveback_active;
  logic                                  fresh;
  logic                                  fresh_paused;
  logic                                  head_valid;
  logic                                  start;

  // The tail and group of a prefetched packet are not needed to send it
  /* verilator lint_off UNUSEDSIGNAL */
  egress_packet_t                        waiting            [PREFETCH_DEPTH];
  egress_packet_t                        head;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                  active;
  logic           [         ESLOT_W-1:0] current_slot;
  logic           [       BANK_ID_W-1:0] bank;
  logic           [       PKT_LEN_W-1:0] remaining;
  logic           [      CELL_INDEX_W:0] cells_left;
  logic           [         ESLOT_W-1:0] next_slot;
  next_state_e                           next_state;
  logic           [         ESLOT_W-1:0] next_known_slot;
  logic                                  next_known;

  logic                                  two_chunks;
  logic                                  first_ends_slot;
  logic                                  crosses;
  logic                                  slot_done;
  logic                                  advance;
  logic                                  needs_next;

  // Prefetched packets, oldest first
  always_ff @(posedge clk) begin
    if (!rst_n) pop_pending <= 1'b0;
    else pop_pending <= pop_issued;
  end

  always_comb begin
    prefetch_count = '0;
    for (int index = 0; index < PREFETCH_DEPTH; index++) begin
      prefetch_count = prefetch_count + PREFETCH_COUNT_W'(waiting_valid[index]);
    end
  end

  assign prefetch_ready = (prefetch_count + PREFETCH_COUNT_W'(pop_pending)) < PREFETCH_COUNT_W'(PREFETCH_DEPTH);
  assign head_valid     = waiting_valid[0];
  assign head           = waiting[0];

  // Hand back the newest paused packet first, so that its queue keeps its order
  always_comb begin
    giveback_index   = '0;
    giveback_waiting = 1'b0;
    for (int index = 0; index < PREFETCH_DEPTH; index++) begin
      if (waiting_valid[index] && pause[waiting[index].tclass]) begin
        giveback_index   = PREFETCH_INDEX_W'(index);
        giveback_waiting = 1'b1;
      end
    end
  end

  // A started packet whose first beat has not left is handed back last, being the oldest of its class
  assign fresh_paused = active && fresh && pause[queue_id[CLASS_W-1:0]];
  assign giveback_request = !pop_pending && (giveback_waiting || fresh_paused);
  assign giveback_active = giveback_grant && !giveback_waiting;

  assign giveback_queue = giveback_waiting ? {waiting[giveback_index].dst_lane, waiting[giveback_index].tclass} :
      queue_id;
  assign giveback_slot = giveback_waiting ? waiting[giveback_index].head : current_slot;

  // Remove started and handed-back packets, then append the arriving one
  always_comb begin
    int unsigned kept;
    next_waiting_valid = '0;
    next_waiting       = waiting;
    kept               = 0;
    for (int index = 0; index < PREFETCH_DEPTH; index++) begin
      if (waiting_valid[index] && !((start && index == 0) || (giveback_grant && giveback_waiting && giveback_index == PREFETCH_INDEX_W'(index)))) begin
        next_waiting[kept]       = waiting[index];
        next_waiting_valid[kept] = 1'b1;
        kept++;
      end
    end
    if (packet_valid && kept < PREFETCH_DEPTH) begin
      next_waiting[kept]       = packet;
      next_waiting_valid[kept] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) waiting_valid <= '0;
    else waiting_valid <= next_waiting_valid;
  end

  always_ff @(posedge clk) begin
    waiting <= next_waiting;
  end

  // Start the next packet when idle or on the last beat, unless its class is paused
  assign start            = head_valid && !pause[head.tclass] && (!active || (issue && last));
  assign start_read       = head_valid && (head.cells > (CELL_INDEX_W + 1)'(1));
  assign start_slot       = head.head;

  // Successor of the current slot
  assign next_known       = (next_state == NEXT_PENDING) || (next_state == NEXT_VALID);
  assign next_known_slot  = (next_state == NEXT_PENDING) ? next_data : next_slot;
  assign need             = active && (next_state == NEXT_NEED);
  assign need_slot        = current_slot;

  // Chunks of the beat
  assign last             = (remaining <= PKT_LEN_W'(HOST_BYTES));
  assign two_chunks       = (remaining > PKT_LEN_W'(BANK_BYTES));
  assign first_ends_slot  = (bank == last_bank);
  assign crosses          = two_chunks && first_ends_slot;
  assign slot_done        = last || (bank >= last_bank - 1'b1);
  assign advance          = !last && slot_done;
  assign needs_next       = crosses || advance;
  assign advance_read     = advance && (cells_left > (CELL_INDEX_W + 1)'(1));
  assign advance_slot     = next_known_slot;

  assign beat_ready       = active && !fresh_paused && (!needs_next || next_known);
  assign first_slot       = current_slot;
  assign first_bank       = bank;
  assign second_valid     = two_chunks;
  assign second_slot      = crosses ? next_known_slot : current_slot;
  assign second_bank      = crosses ? '0 : bank + 1'b1;
  assign keep_bytes       = last ? remaining[7:0] : 8'(HOST_BYTES);

  // Slots whose last chunk is read by this beat
  assign free_first       = slot_done;
  assign free_first_slot  = current_slot;
  assign free_second      = crosses && last;
  assign free_second_slot = next_known_slot;

  // Walk the packet one beat at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      current_slot <= '0;
      bank         <= '0;
      remaining    <= '0;
      cells_left   <= '0;
      next_slot    <= '0;
      next_state   <= NEXT_NONE;
      user         <= '0;
      queue_id     <= '0;
      fresh        <= 1'b0;
    end else if (giveback_active) begin
      active     <= 1'b0;
      fresh      <= 1'b0;
      next_state <= NEXT_NONE;
    end else if (start) begin
      active <= 1'b1;
      fresh <= 1'b1;
      current_slot <= head.head;
      bank <= '0;
      remaining <= head.bytes;
      cells_left <= head.cells - 1'b1;
      user <= '{reserved: '0, multicast: head.multicast, src_adapter: head.src_adapter, tclass: head.tclass};
      queue_id <= {head.dst_lane, head.tclass};
      if (!start_read) next_state <= NEXT_NONE;
      else if (start_grant) next_state <= NEXT_PENDING;
      else next_state <= NEXT_NEED;
    end else begin
      if (issue) fresh <= 1'b0;
      if (issue && last) active <= 1'b0;
      if (issue && !last) remaining <= remaining - PKT_LEN_W'(HOST_BYTES);
      if (issue && advance) begin
        current_slot <= next_known_slot;
        bank         <= crosses ? BANK_ID_W'(1) : '0;
        cells_left   <= cells_left - 1'b1;
        next_state   <= advance_read ? NEXT_PENDING : NEXT_NONE;
      end else begin
        if (issue) bank <= bank + 2'd2;
        if (need_grant) begin
          next_state <= NEXT_PENDING;
        end else if (next_state == NEXT_PENDING) begin
          next_slot  <= next_data;
          next_state <= NEXT_VALID;
        end
      end
    end
  end

endmodule

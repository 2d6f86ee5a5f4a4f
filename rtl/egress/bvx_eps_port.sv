// Port context of the host transmit side

module bvx_eps_port
  import bvx_pkg::*;
#(
  parameter int unsigned PREFETCH_DEPTH = 3
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [BANK_ID_W-1:0] last_bank,

  // Packet prefetch
  input  logic           pop_issued,
  input  logic           packet_valid,
  input  egress_packet_t packet,
  output logic           prefetch_ready,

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

  logic                                  pop_pending;
  logic           [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic                                  waiting_valid;

  // The tail and group of a prefetched packet are not needed to send it
  /* verilator lint_off UNUSEDSIGNAL */
  egress_packet_t                        waiting;
  logic                                  prefetch_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  start;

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

  // Prefetched packets
  always_ff @(posedge clk) begin
    if (!rst_n) pop_pending <= 1'b0;
    else pop_pending <= pop_issued;
  end

  assign prefetch_ready = (prefetch_count + PREFETCH_COUNT_W'(pop_pending)) < PREFETCH_COUNT_W'(PREFETCH_DEPTH);

  bvx_fifo #(
    .DEPTH(PREFETCH_DEPTH),
    .WIDTH($bits(egress_packet_t))
  ) u_prefetch (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(packet_valid),
    .in_ready(prefetch_room),
    .in_data(packet),
    .out_valid(waiting_valid),
    .out_ready(start),
    .out_data(waiting),
    .count(prefetch_count)
  );

  // Start the next packet when idle or on the last beat
  assign start            = waiting_valid && (!active || (issue && last));
  assign start_read       = waiting_valid && (waiting.cells > (CELL_INDEX_W + 1)'(1));
  assign start_slot       = waiting.head;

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

  assign beat_ready       = active && (!needs_next || next_known);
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
    end else if (start) begin
      active <= 1'b1;
      current_slot <= waiting.head;
      bank <= '0;
      remaining <= waiting.bytes;
      cells_left <= waiting.cells - 1'b1;
      user <= '{
          reserved: '0,
          multicast: waiting.multicast,
          src_adapter: waiting.src_adapter,
          tclass: waiting.tclass
      };
      queue_id <= {waiting.dst_lane, waiting.tclass};
      if (!start_read) next_state <= NEXT_NONE;
      else if (start_grant) next_state <= NEXT_PENDING;
      else next_state <= NEXT_NEED;
    end else begin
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

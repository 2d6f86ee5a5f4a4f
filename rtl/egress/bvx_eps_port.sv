// Port context of the host transmit side

module bvx_eps_port
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
#(
  parameter int unsigned PREFETCH_DEPTH = POP_LATENCY + 2,
  parameter int unsigned SLOT_DEPTH = 4
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [  BANK_ID_W-1:0] last_bank,
  input logic [NUM_CLASSES-1:0] pause,

  // Packet prefetch
  input  logic           pop_issued,
  input  logic                  packet_valid,
  input  egress_packet_t        packet,
  input  logic [REFCOUNT_W-1:0] packet_fanout,
  output logic           prefetch_ready,

  // Waiting packet of a paused class to hand back
  output logic                giveback_request,
  output logic [EQUEUE_W-1:0] giveback_queue,
  output logic [ ESLOT_W-1:0] giveback_slot,
  input  logic                giveback_grant,

  // Successor reads, one per packet, then reads two cells ahead
  input  logic [ESLOT_W-1:0] next_data,
  output logic               next_request,
  output logic [ESLOT_W-1:0] next_address,
  input  logic               next_grant,
  input  logic [ESLOT_W-1:0] skip_data,
  output logic               skip_request,
  output logic [ESLOT_W-1:0] skip_address,
  input  logic               skip_grant,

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
  output logic [  EQUEUE_W-1:0] queue_id,
  output logic [REFCOUNT_W-1:0] fanout
);

  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned PREFETCH_INDEX_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOT_DEPTH + 1);

  logic           [     POP_LATENCY-1:0] pop_flight;
  logic                                  pop_pending;
  logic           [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic           [  PREFETCH_DEPTH-1:0] waiting_valid;
  logic           [  PREFETCH_DEPTH-1:0] next_waiting_valid;
  egress_packet_t                        next_waiting       [PREFETCH_DEPTH];
  logic           [      REFCOUNT_W-1:0] waiting_fanout     [PREFETCH_DEPTH];
  logic           [      REFCOUNT_W-1:0] next_waiting_fanout[PREFETCH_DEPTH];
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
  logic           [       BANK_ID_W-1:0] bank;
  logic           [       PKT_LEN_W-1:0] remaining;

  // Slots of the current packet in order, the first being read now
  logic           [         ESLOT_W-1:0] slots              [SLOT_DEPTH];
  logic           [    SLOT_COUNT_W-1:0] slot_count;
  logic           [      CELL_INDEX_W:0] fetch_left;
  logic                                  fetch_first;
  logic                                  fetch_room;
  logic                                  pending;
  logic                                  pending_skip;
  logic           [         ESLOT_W-1:0] pending_data;
  logic           [         ESLOT_W-1:0] latest;
  logic           [         ESLOT_W-1:0] before_latest;
  logic                                  start_fetch;
  logic                                  drop_slot;
  logic           [    SLOT_COUNT_W-1:0] append_slot;

  logic                                  two_chunks;
  logic                                  first_ends_slot;
  logic                                  crosses;
  logic                                  slot_done;
  logic                                  advance;

  // Prefetched packets, oldest first
  always_ff @(posedge clk) begin
    if (!rst_n) pop_flight <= '0;
    else pop_flight <= {pop_flight[POP_LATENCY-2:0], pop_issued};
  end

  assign pop_pending = (pop_flight != '0);

  // Count waiting packets and pops still in flight
  always_comb begin
    prefetch_count = '0;
    for (int index = 0; index < PREFETCH_DEPTH; index++) begin
      prefetch_count = prefetch_count + PREFETCH_COUNT_W'(waiting_valid[index]);
    end
    for (int index = 0; index < POP_LATENCY; index++) begin
      prefetch_count = prefetch_count + PREFETCH_COUNT_W'(pop_flight[index]);
    end
  end

  assign prefetch_ready = prefetch_count < PREFETCH_COUNT_W'(PREFETCH_DEPTH);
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
  assign giveback_slot = giveback_waiting ? waiting[giveback_index].head : slots[0];

  // Remove started and handed-back packets, then append the arriving one
  always_comb begin
    int unsigned kept;
    next_waiting_valid  = '0;
    next_waiting        = waiting;
    next_waiting_fanout = waiting_fanout;
    kept                = 0;
    for (int index = 0; index < PREFETCH_DEPTH; index++) begin
      if (waiting_valid[index] && !((start && index == 0) || (giveback_grant && giveback_waiting && giveback_index == PREFETCH_INDEX_W'(index)))) begin
        next_waiting[kept]        = waiting[index];
        next_waiting_fanout[kept] = waiting_fanout[index];
        next_waiting_valid[kept]  = 1'b1;
        kept++;
      end
    end
    if (packet_valid && kept < PREFETCH_DEPTH) begin
      next_waiting[kept]        = packet;
      next_waiting_fanout[kept] = packet_fanout;
      next_waiting_valid[kept]  = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) waiting_valid <= '0;
    else waiting_valid <= next_waiting_valid;
  end

  always_ff @(posedge clk) begin
    waiting        <= next_waiting;
    waiting_fanout <= next_waiting_fanout;
  end

  // Start the next packet when idle or on the last beat, unless its class is paused
  assign start = head_valid && !pause[head.tclass] && (!active || (issue && last));

  // Fetch the slots of the packet ahead of its beats
  // A fetched slot is registered before it addresses a link RAM, so a skip read, two cells ahead, keeps one
  // slot per cycle coming.
  assign start_fetch  = start && (head.cells > (CELL_INDEX_W + 1)'(1));
  assign fetch_room   = (32'(slot_count) + 32'(pending)) < SLOT_DEPTH;
  assign next_request = start_fetch || (active && !start && !fresh_paused && fetch_first && fetch_room);
  assign next_address = start_fetch ? head.head : latest;
  assign skip_request = active && !start && !fresh_paused && !fetch_first && (fetch_left != '0) && fetch_room;
  assign skip_address = pending ? latest : before_latest;
  assign pending_data = pending_skip ? skip_data : next_data;

  // Chunks of the beat
  assign last             = (remaining <= PKT_LEN_W'(HOST_BYTES));
  assign two_chunks       = (remaining > PKT_LEN_W'(BANK_BYTES));
  assign first_ends_slot  = (bank == last_bank);
  assign crosses          = two_chunks && first_ends_slot;
  assign slot_done        = last || (bank >= last_bank - 1'b1);
  assign advance          = !last && slot_done;

  assign beat_ready       = active && !fresh_paused && (slot_count > (crosses ? SLOT_COUNT_W'(1) : '0));
  assign first_slot       = slots[0];
  assign first_bank       = bank;
  assign second_valid     = two_chunks;
  assign second_slot      = crosses ? slots[1] : slots[0];
  assign second_bank      = crosses ? '0 : bank + 1'b1;
  assign keep_bytes       = last ? remaining[7:0] : 8'(HOST_BYTES);

  // Slots whose last chunk is read by this beat
  assign free_first       = slot_done;
  assign free_first_slot  = slots[0];
  assign free_second      = crosses && last;
  assign free_second_slot = slots[1];

  // Walk the packet one beat at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active        <= 1'b0;
      bank          <= '0;
      remaining     <= '0;
      user          <= '0;
      queue_id      <= '0;
      fanout        <= '0;
      fresh         <= 1'b0;
      slot_count    <= '0;
      fetch_left    <= '0;
      fetch_first   <= 1'b0;
      pending       <= 1'b0;
      pending_skip  <= 1'b0;
      latest        <= '0;
      before_latest <= '0;
    end else if (giveback_active) begin
      active     <= 1'b0;
      fresh      <= 1'b0;
      slot_count <= '0;
      fetch_left <= '0;
      pending    <= 1'b0;
    end else if (start) begin
      active       <= 1'b1;
      fresh        <= 1'b1;
      bank         <= '0;
      remaining    <= head.bytes;
      user         <= '{reserved: '0, multicast: head.multicast, src_adapter: head.src_adapter, tclass: head.tclass};
      queue_id     <= {head.dst_lane, head.tclass};
      fanout       <= waiting_fanout[0];
      slot_count   <= SLOT_COUNT_W'(1);
      latest       <= head.head;
      pending      <= start_fetch && next_grant;
      pending_skip <= 1'b0;
      fetch_first  <= start_fetch && !next_grant;
      fetch_left   <= head.cells - ((start_fetch && next_grant) ? (CELL_INDEX_W + 1)'(2) : (CELL_INDEX_W + 1)'(1));
    end else begin
      if (issue) fresh <= 1'b0;
      if (issue && last) active <= 1'b0;
      if (issue && !last) remaining <= remaining - PKT_LEN_W'(HOST_BYTES);
      if (issue && advance) bank <= crosses ? BANK_ID_W'(1) : '0;
      else if (issue) bank <= bank + 2'd2;

      // Drop the finished slot and append the fetched one
      slot_count <= slot_count - SLOT_COUNT_W'(drop_slot) + SLOT_COUNT_W'(pending);
      if (pending) begin
        latest        <= pending_data;
        before_latest <= latest;
      end

      // Track the fetch in flight
      pending      <= (next_request && next_grant) || (skip_request && skip_grant);
      pending_skip <= skip_request && skip_grant;
      if (next_request && next_grant) fetch_first <= 1'b0;
      if ((next_request && next_grant) || (skip_request && skip_grant)) fetch_left <= fetch_left - 1'b1;
    end
  end

  // Shift the slot list as beats finish slots
  assign drop_slot   = issue && advance;
  assign append_slot = slot_count - SLOT_COUNT_W'(drop_slot);

  always_ff @(posedge clk) begin
    if (start && !giveback_active) begin
      slots[0] <= head.head;
    end else begin
      for (int index = 0; index < SLOT_DEPTH; index++) begin
        if (pending && (append_slot == SLOT_COUNT_W'(index))) slots[index] <= pending_data;
        else if (drop_slot && (index + 1 < SLOT_DEPTH)) slots[index] <= slots[index+1];
      end
    end
  end

endmodule

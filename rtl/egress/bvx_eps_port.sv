// Port context of the host transmit side

module bvx_eps_port
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
#(
  parameter int unsigned PREFETCH_DEPTH = POP_LATENCY + 2,
  parameter int unsigned SLOT_DEPTH = 6
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [  BANK_ID_W-1:0] last_bank,
  input logic [NUM_CLASSES-1:0] pause,
  input logic                   discard,

  // Packet prefetch
  input  logic           pop_issued,
  input  logic                  packet_valid,
  input  egress_packet_t        packet,
  input  logic [REFCOUNT_W-1:0] packet_fanout,
  input  logic [   ESLOT_W-1:0] packet_second,
  output logic           prefetch_ready,

  // Waiting packet of a paused class to hand back
  output logic                giveback_request,
  output logic [EQUEUE_W-1:0] giveback_queue,
  output logic [ ESLOT_W-1:0] giveback_slot,
  input  logic                giveback_grant,

  // One read two cells ahead, then reads three cells ahead
  input  logic [ESLOT_W-1:0] skip_data,
  output logic               skip_request,
  output logic [ESLOT_W-1:0] skip_address,
  input  logic               skip_grant,
  input  logic [ESLOT_W-1:0] third_data,
  output logic               third_request,
  output logic [ESLOT_W-1:0] third_address,
  input  logic               third_grant,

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
  output logic                      drop,

  // Packets popped, waiting or under way
  output logic                      holding,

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

  // Link table of the next read, named by how far ahead it reads
  typedef enum logic [1:0] {
    FETCH_SKIP  = 2'd1,
    FETCH_THIRD = 2'd2
  } fetch_kind_e;

  logic           [     POP_LATENCY-1:0] pop_flight;
  logic                                  pop_pending;
  logic           [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic           [  PREFETCH_DEPTH-1:0] waiting_valid;
  logic           [  PREFETCH_DEPTH-1:0] next_waiting_valid;
  egress_packet_t                        next_waiting       [PREFETCH_DEPTH];
  logic           [      REFCOUNT_W-1:0] waiting_fanout     [PREFETCH_DEPTH];
  logic           [      REFCOUNT_W-1:0] next_waiting_fanout[PREFETCH_DEPTH];
  logic           [         ESLOT_W-1:0] waiting_second     [PREFETCH_DEPTH];
  logic           [         ESLOT_W-1:0] next_waiting_second[PREFETCH_DEPTH];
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
  logic                                  dropping;
  logic           [       BANK_ID_W-1:0] bank;
  logic           [       PKT_LEN_W-1:0] remaining;

  // Slots of the current packet in order, the first being read now
  logic           [         ESLOT_W-1:0] slots              [SLOT_DEPTH];
  logic           [    SLOT_COUNT_W-1:0] slot_count;
  logic           [      CELL_INDEX_W:0] fetch_left;
  fetch_kind_e                           fetch_step;
  logic                                  fetch_room;
  logic                                  fetch_request;
  logic                                  fetch_grant;
  logic           [         ESLOT_W-1:0] fetch_address;
  logic           [                 1:0] flight_valid;
  fetch_kind_e                           flight_kind        [2];
  logic           [                 1:0] flight_count;
  logic           [                 1:0] known_index;
  logic           [         ESLOT_W-1:0] known              [3];
  logic                                  pending;
  logic           [         ESLOT_W-1:0] pending_data;
  logic                                  start_fetch;
  logic                                  slot_needed;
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

  // Remove started and handed-back packets, then append the arriving one. Both outcomes of a start
  // are compacted side by side and chosen last, because start comes late from the beat arbiter.
  egress_packet_t                        compact_waiting    [2][PREFETCH_DEPTH];
  logic           [      REFCOUNT_W-1:0] compact_fanout     [2][PREFETCH_DEPTH];
  logic           [         ESLOT_W-1:0] compact_second     [2][PREFETCH_DEPTH];
  logic           [  PREFETCH_DEPTH-1:0] compact_valid      [2];

  always_comb begin
    for (int started = 0; started < 2; started++) begin
      int unsigned kept;
      compact_valid[started]   = '0;
      compact_waiting[started] = waiting;
      compact_fanout[started]  = waiting_fanout;
      compact_second[started]  = waiting_second;
      kept                     = 0;
      for (int index = 0; index < PREFETCH_DEPTH; index++) begin
        if (waiting_valid[index] && !((started != 0 && index == 0) || (giveback_grant && giveback_waiting && giveback_index == PREFETCH_INDEX_W'(index)))) begin
          compact_waiting[started][kept] = waiting[index];
          compact_fanout[started][kept]  = waiting_fanout[index];
          compact_second[started][kept]  = waiting_second[index];
          compact_valid[started][kept]   = 1'b1;
          kept++;
        end
      end
      if (packet_valid && kept < PREFETCH_DEPTH) begin
        compact_waiting[started][kept] = packet;
        compact_fanout[started][kept]  = packet_fanout;
        compact_second[started][kept]  = packet_second;
        compact_valid[started][kept]   = 1'b1;
      end
    end
  end

  assign next_waiting_valid  = compact_valid[start];
  assign next_waiting        = compact_waiting[start];
  assign next_waiting_fanout = compact_fanout[start];
  assign next_waiting_second = compact_second[start];

  always_ff @(posedge clk) begin
    if (!rst_n) waiting_valid <= '0;
    else waiting_valid <= next_waiting_valid;
  end

  always_ff @(posedge clk) begin
    waiting        <= next_waiting;
    waiting_fanout <= next_waiting_fanout;
    waiting_second <= next_waiting_second;
  end

  // Start the next packet when idle or on the last beat, unless its class is paused
  assign start = head_valid && !pause[head.tclass] && (!active || (issue && last));

  assign holding = active || (waiting_valid != '0) || pop_pending;

  // Drop a packet that starts, or has not offered its first beat, while the port is out of service
  always_ff @(posedge clk) begin
    if (!rst_n) dropping <= 1'b0;
    else if (start) dropping <= discard;
    else if (fresh && discard) dropping <= 1'b1;
  end

  assign drop = dropping || (active && fresh && discard);

  // Fetch the slots of the packet ahead of its beats
  // A packet comes with its first two slots. A fetched slot is registered before it addresses a link table,
  // and a table answers two cycles later, so after one two-ahead read, reads three cells ahead keep one slot
  // per cycle coming. The address is the slot that many cells back from the one fetched, found among the
  // last three known.
  assign start_fetch   = start && (head.cells > (CELL_INDEX_W + 1)'(2));
  assign flight_count  = 2'(flight_valid[0]) + 2'(flight_valid[1]);
  assign fetch_room    = (32'(slot_count) + 32'(flight_count)) < SLOT_DEPTH;
  assign fetch_request = active && !fresh_paused && (fetch_left != '0) && fetch_room;
  assign known_index   = 2'(fetch_step) - flight_count;
  assign fetch_address = known[known_index];

  assign skip_request  = start_fetch || (fetch_request && (fetch_step == FETCH_SKIP));
  assign skip_address  = start_fetch ? head.head : fetch_address;
  assign third_request = fetch_request && (fetch_step == FETCH_THIRD);
  assign third_address = fetch_address;
  assign fetch_grant   = (skip_request && skip_grant) || (third_request && third_grant);

  // Take the slot read two cycles ago
  assign pending = flight_valid[1];

  always_comb begin
    pending_data = (flight_kind[1] == FETCH_THIRD) ? third_data : skip_data;
  end

  // Chunks of the beat
  assign last             = (remaining <= PKT_LEN_W'(HOST_BYTES));
  assign two_chunks       = (remaining > PKT_LEN_W'(BANK_BYTES));
  assign first_ends_slot  = (bank == last_bank);
  assign crosses          = two_chunks && first_ends_slot;
  assign slot_done        = last || (bank >= last_bank - 1'b1);
  assign advance          = !last && slot_done;

  // Keep the slot being read while the next fetch still addresses it, unless that read is granted now.
  // A freed slot can be refilled and relinked before a starved fetch reads its link.
  assign slot_needed      = (fetch_left != '0) && (32'(slot_count) <= 32'(known_index) + 1) &&
      !(third_request && third_grant);

  assign beat_ready       = active && !fresh_paused && (slot_count > (crosses ? SLOT_COUNT_W'(1) : '0)) &&
      !(advance && slot_needed);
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
      fetch_step    <= FETCH_SKIP;
      flight_valid  <= '0;
      flight_kind   <= '{default: FETCH_SKIP};
      known         <= '{default: '0};
    end else if (giveback_active) begin
      active       <= 1'b0;
      fresh        <= 1'b0;
      slot_count   <= '0;
      fetch_left   <= '0;
      flight_valid <= '0;
    end else if (start) begin
      active       <= 1'b1;
      fresh        <= 1'b1;
      bank         <= '0;
      remaining    <= head.bytes;
      user         <= '{reserved: '0, multicast: head.multicast, src_adapter: head.src_adapter, tclass: head.tclass};
      queue_id     <= {head.dst_lane, head.tclass};
      fanout       <= waiting_fanout[0];
      slot_count   <= (head.cells > (CELL_INDEX_W + 1)'(1)) ? SLOT_COUNT_W'(2) : SLOT_COUNT_W'(1);
      known[0]     <= waiting_second[0];
      known[1]     <= head.head;
      flight_valid <= {1'b0, start_fetch && skip_grant};
      flight_kind[0] <= FETCH_SKIP;
      fetch_step   <= (start_fetch && skip_grant) ? FETCH_THIRD : FETCH_SKIP;
      if (!start_fetch) fetch_left <= '0;
      else if (skip_grant) fetch_left <= head.cells - (CELL_INDEX_W + 1)'(3);
      else fetch_left <= head.cells - (CELL_INDEX_W + 1)'(2);
    end else begin
      if (issue) fresh <= 1'b0;
      if (issue && last) active <= 1'b0;
      if (issue && !last) remaining <= remaining - PKT_LEN_W'(HOST_BYTES);
      if (issue && advance) bank <= crosses ? BANK_ID_W'(1) : '0;
      else if (issue) bank <= bank + 2'd2;

      // Drop the finished slot and append the fetched one
      slot_count <= slot_count - SLOT_COUNT_W'(drop_slot) + SLOT_COUNT_W'(pending);
      if (pending) known <= '{pending_data, known[0], known[1]};

      // Track the fetches in flight
      flight_valid   <= {flight_valid[0], fetch_grant};
      flight_kind[0] <= fetch_step;
      flight_kind[1] <= flight_kind[0];
      if (fetch_grant) begin
        fetch_left <= fetch_left - 1'b1;
        if (fetch_step != FETCH_THIRD) fetch_step <= fetch_kind_e'(fetch_step + 1'b1);
      end
    end
  end

  // Shift the slot list as beats finish slots
  assign drop_slot   = issue && advance;
  assign append_slot = slot_count - SLOT_COUNT_W'(drop_slot);

  always_ff @(posedge clk) begin
    if (start && !giveback_active) begin
      slots[0] <= head.head;
      slots[1] <= waiting_second[0];
    end else begin
      for (int index = 0; index < SLOT_DEPTH; index++) begin
        if (pending && (append_slot == SLOT_COUNT_W'(index))) slots[index] <= pending_data;
        else if (drop_slot && (index + 1 < SLOT_DEPTH)) slots[index] <= slots[index+1];
      end
    end
  end

endmodule

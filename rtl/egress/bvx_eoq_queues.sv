// Egress packet descriptor queues

module bvx_eoq_queues
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Whole packet or one copy of a multicast packet
  input logic                  enqueue,
  input logic                  enqueue_first,
  input egress_packet_t        enqueue_packet,
  input logic [REFCOUNT_W-1:0] enqueue_fanout,

  // Head packet toward the port scheduler
  input  logic                             pop,
  input  logic           [   EQUEUE_W-1:0] pop_queue,
  output logic                             popped_valid,
  output egress_packet_t                   popped_packet,
  output logic           [ REFCOUNT_W-1:0] popped_fanout,
  output logic           [    ESLOT_W-1:0] popped_second,
  output logic           [NUM_EQUEUES-1:0] nonempty,

  // Successor of the popped head cell from the cell links
  output logic                             second_read,
  output logic           [    ESLOT_W-1:0] second_slot,
  input  logic           [    ESLOT_W-1:0] second_data,

  // Unstarted packet handed back to the head of its queue
  input logic                giveback,
  input logic [EQUEUE_W-1:0] giveback_queue,
  input logic [ ESLOT_W-1:0] giveback_slot,

  // Slots released from a queue by the host side
  input  logic                                 slot_free,
  input  logic [   EQUEUE_W-1:0]               slot_free_queue,
  output logic [NUM_EQUEUES-1:0][ECOUNT_W-1:0] queue_slots
);

  // Shared by every copy of a packet, so the lane and class come from the queue instead
  typedef struct packed {
    logic [ESLOT_W-1:0]    tail;
    logic [CELL_INDEX_W:0] cells;
    logic [PKT_LEN_W-1:0]  bytes;
    logic [ADAPTER_W-1:0]  src_adapter;
    logic                  multicast;
    logic [MCGROUP_W-1:0]  mc_group;
    logic [REFCOUNT_W-1:0] fanout;
  } descriptor_t;

  // Lists per queue, one more than the cycles from a pop to the new head of its list
  localparam int unsigned LISTS = POP_LATENCY + 1;
  localparam int unsigned LIST_W = $clog2(LISTS);

  // Turn arithmetic wraps at the list count
  if (LISTS != 2 ** LIST_W) begin : g_lists_check
    $error("the list count must be a power of two");
  end

  // Pop in flight toward its answer
  typedef struct packed {
    logic [EQUEUE_W-1:0] queue_id;
    logic [LIST_W-1:0]   list;
    logic [ESLOT_W-1:0]  slot;
    logic                last;
    logic                forward;
    logic [ESLOT_W-1:0]  forward_slot;
  } pop_stage_t;

  localparam int unsigned LINK_ADDRESS_W = LANE_W + ESLOT_W;

  localparam int unsigned DESCRIPTOR_W = $bits(descriptor_t);

  logic        [NUM_EQUEUES-1:0][LISTS-1:0][ESLOT_W-1:0] head;
  logic        [NUM_EQUEUES-1:0][LISTS-1:0][ESLOT_W-1:0] tail;
  logic        [NUM_EQUEUES-1:0][   ECOUNT_W-1:0]        packets;
  logic        [NUM_EQUEUES-1:0][     LIST_W-1:0]        pop_list;

  logic        [    EQUEUE_W-1:0]                        enqueue_queue;
  logic        [      LIST_W-1:0]                        enqueue_list;
  logic                                                  enqueue_append;
  logic        [      LIST_W-1:0]                        giveback_list;
  logic                                                  giveback_link;
  logic        [      LANE_W-1:0]                        link_lane;
  descriptor_t                                           enqueue_descriptor;
  logic        [      LIST_W-1:0]                        popped_list;
  logic        [     ESLOT_W-1:0]                        pop_slot;
  logic                                                  pop_forward;

  logic                                                  next_write;
  logic        [LINK_ADDRESS_W-1:0]                      next_write_address;
  logic        [     ESLOT_W-1:0]                        next_write_data;
  logic                                                  descriptor_write;
  logic        [     ESLOT_W-1:0]                        descriptor_address;
  descriptor_t                                           descriptor_data;
  descriptor_t                                           read_descriptor;
  logic        [     ESLOT_W-1:0]                        read_next;

  logic        [ POP_LATENCY-1:0]                        stage_valid;
  pop_stage_t                                            stage              [POP_LATENCY];
  logic                                                  answer_valid;
  pop_stage_t                                            answer;
  logic        [     ESLOT_W-1:0]                        answer_next;

  // Split each queue over lists taken in turn
  // A list is popped at most every fourth cycle, so its new head is back from the pin-flop tables before the
  // list is popped again. The port scheduler holds hand-backs while a pop of the port is in flight.
  assign enqueue_queue  = {enqueue_packet.dst_lane, enqueue_packet.tclass};
  assign enqueue_list   = pop_list[enqueue_queue] + LIST_W'(packets[enqueue_queue]);
  assign enqueue_append = enqueue && (packets[enqueue_queue] >= ECOUNT_W'(LISTS));

  // Put a handed-back packet in front of the list before the turn, which then goes first
  assign giveback_list = pop_list[giveback_queue] - 1'b1;
  assign giveback_link = giveback && (packets[giveback_queue] >= ECOUNT_W'(LISTS));
  assign link_lane     = giveback ? giveback_queue[EQUEUE_W-1:CLASS_W] : enqueue_packet.dst_lane;

  assign enqueue_descriptor = '{
          tail: enqueue_packet.tail,
          cells: enqueue_packet.cells,
          bytes: enqueue_packet.bytes,
          src_adapter: enqueue_packet.src_adapter,
          multicast: enqueue_packet.multicast,
          mc_group: enqueue_packet.mc_group,
          fanout: enqueue_fanout
      };

  // Register the table writes, so that the bank choice starts from a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_write       <= 1'b0;
      descriptor_write <= 1'b0;
    end else begin
      next_write       <= enqueue_append || giveback_link;
      descriptor_write <= enqueue && enqueue_first;
    end
  end

  always_ff @(posedge clk) begin
    next_write_address <= {link_lane, giveback ? giveback_slot : tail[enqueue_queue][enqueue_list]};
    next_write_data    <= giveback ? head[giveback_queue][giveback_list] : enqueue_packet.head;
    descriptor_address <= enqueue_packet.head;
    descriptor_data    <= enqueue_descriptor;
  end

  // Head of the list whose turn it is
  assign popped_list = pop_list[pop_queue];
  assign pop_slot    = head[pop_queue][popped_list];

  // Catch an append behind the packet being popped, since the table returns old data
  assign pop_forward = enqueue_append && (enqueue_queue == pop_queue) && (enqueue_list == popped_list) &&
      (tail[pop_queue][popped_list] == pop_slot);

  // Carry the pop through the table latency
  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[POP_LATENCY-2:0], pop};
  end

  always_ff @(posedge clk) begin
    stage[0] <= '{
        queue_id: pop_queue,
        list: popped_list,
        slot: pop_slot,
        last: (packets[pop_queue] <= ECOUNT_W'(LISTS)) && !pop_forward,
        forward: pop_forward,
        forward_slot: enqueue_packet.head
    };
    for (int index = 1; index < POP_LATENCY; index++) begin
      stage[index] <= stage[index-1];
    end
  end

  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(DESCRIPTOR_W),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
  ) u_descriptor (
    .clk(clk),
    .rst_n(rst_n),
    .write(descriptor_write),
    .write_address(descriptor_address),
    .write_data(descriptor_data),
    .read(stage_valid[0]),
    .read_address(stage[0].slot),
    .read_data(read_descriptor)
  );

  // Packet links per local lane, since a multicast packet sits in the queues of several lanes
  bvx_ram_1r1w #(
    .DEPTH(NUM_LANES * EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1),
    .PIN_FLOPS(1'b1)
  ) u_packet_next (
    .clk(clk),
    .rst_n(rst_n),
    .write(next_write),
    .write_address(next_write_address),
    .write_data(next_write_data),
    .read(stage_valid[0]),
    .read_address({stage[0].queue_id[EQUEUE_W-1:CLASS_W], stage[0].slot}),
    .read_data(read_next)
  );

  // Read the second cell of the popped packet with its descriptor
  assign second_read = stage_valid[0];
  assign second_slot = stage[0].slot;

  // Answer the pop
  assign answer_valid = stage_valid[POP_LATENCY-1];
  assign answer       = stage[POP_LATENCY-1];
  assign answer_next  = answer.forward ? answer.forward_slot : read_next;
  assign popped_valid = answer_valid;

  assign popped_packet = '{
          head: answer.slot,
          tail: read_descriptor.tail,
          cells: read_descriptor.cells,
          bytes: read_descriptor.bytes,
          src_adapter: read_descriptor.src_adapter,
          dst_lane: answer.queue_id[EQUEUE_W-1:CLASS_W],
          tclass: answer.queue_id[CLASS_W-1:0],
          multicast: read_descriptor.multicast,
          mc_group: read_descriptor.mc_group
      };

  assign popped_fanout = read_descriptor.fanout;
  assign popped_second = second_data;

  // List heads and tails, turn and packet counts
  for (genvar index = 0; index < NUM_EQUEUES; index++) begin : g_queue
    logic queue_enqueue;
    logic queue_pop;
    logic queue_free;
    logic queue_giveback;
    logic queue_answer;

    assign queue_enqueue  = enqueue && (enqueue_queue == EQUEUE_W'(index));
    assign queue_pop      = pop && (pop_queue == EQUEUE_W'(index));
    assign queue_free     = slot_free && (slot_free_queue == EQUEUE_W'(index));
    assign queue_giveback = giveback && (giveback_queue == EQUEUE_W'(index));
    assign queue_answer   = answer_valid && !answer.last && (answer.queue_id == EQUEUE_W'(index));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head[index]        <= '0;
        tail[index]        <= '0;
        packets[index]     <= '0;
        pop_list[index]    <= '0;
        queue_slots[index] <= '0;
      end else begin
        if (queue_answer) head[index][answer.list] <= answer_next;
        if (queue_enqueue) begin
          tail[index][enqueue_list] <= enqueue_packet.head;
          if (packets[index] < ECOUNT_W'(LISTS)) head[index][enqueue_list] <= enqueue_packet.head;
        end
        if (queue_giveback) begin
          head[index][giveback_list] <= giveback_slot;
          if (packets[index] < ECOUNT_W'(LISTS)) tail[index][giveback_list] <= giveback_slot;
        end
        if (queue_pop) pop_list[index] <= pop_list[index] + 1'b1;
        else if (queue_giveback) pop_list[index] <= pop_list[index] - 1'b1;
        packets[index] <= packets[index] + ECOUNT_W'(queue_enqueue) - ECOUNT_W'(queue_pop) + ECOUNT_W'(queue_giveback);
        queue_slots[index] <= queue_slots[index] + (queue_enqueue ? ECOUNT_W'(enqueue_packet.cells) : '0) -
            ECOUNT_W'(queue_free);
      end
    end

    assign nonempty[index] = (packets[index] != '0);
  end

endmodule

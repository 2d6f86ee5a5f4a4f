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
  output logic           [NUM_EQUEUES-1:0] nonempty,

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

  localparam int unsigned LINK_ADDRESS_W = LANE_W + ESLOT_W;

  localparam int unsigned DESCRIPTOR_W = $bits(descriptor_t);

  logic        [NUM_EQUEUES-1:0][1:0][ESLOT_W-1:0] head;
  logic        [NUM_EQUEUES-1:0][1:0][ESLOT_W-1:0] tail;
  logic        [NUM_EQUEUES-1:0][     ECOUNT_W-1:0] packets;
  logic        [NUM_EQUEUES-1:0]                    pop_list;

  logic        [    EQUEUE_W-1:0]                   enqueue_queue;
  logic                                             enqueue_list;
  logic                                             enqueue_append;
  logic                                             giveback_list;
  logic                                             giveback_link;
  logic                                             next_write;
  logic        [LINK_ADDRESS_W-1:0]                 next_write_address;
  logic        [      LANE_W-1:0]                   link_lane;
  logic        [     ESLOT_W-1:0]                   next_write_data;
  descriptor_t                                      enqueue_descriptor;
  logic                                             popped_list;
  logic        [     ESLOT_W-1:0]                   pop_slot;
  logic                                             pop_forward;
  descriptor_t                                      read_descriptor;
  logic        [     ESLOT_W-1:0]                   read_next;

  logic                                             stage_valid;
  logic        [    EQUEUE_W-1:0]                   stage_queue;
  logic                                             stage_list;
  logic        [     ESLOT_W-1:0]                   stage_slot;
  logic                                             stage_last;
  logic                                             stage_forward;
  logic        [     ESLOT_W-1:0]                   stage_forward_slot;
  logic        [     ESLOT_W-1:0]                   stage_next;

  // Split each queue over two lists taken in turn
  // A list is popped at most every other cycle, so the link read of one pop is registered before the next pop
  // of that list uses it as an address.
  assign enqueue_queue  = {enqueue_packet.dst_lane, enqueue_packet.tclass};
  assign enqueue_list   = pop_list[enqueue_queue] ^ packets[enqueue_queue][0];
  assign enqueue_append = enqueue && (packets[enqueue_queue] > ECOUNT_W'(1));

  // Put a handed-back packet in front of the other list, which then goes first
  assign giveback_list = !pop_list[giveback_queue];
  assign giveback_link = giveback && (packets[giveback_queue] > ECOUNT_W'(1));
  assign next_write = enqueue_append || giveback_link;
  assign link_lane = giveback ? giveback_queue[EQUEUE_W-1:CLASS_W] : enqueue_packet.dst_lane;
  assign next_write_address = {link_lane, giveback ? giveback_slot : tail[enqueue_queue][enqueue_list]};
  assign next_write_data = giveback ? head[giveback_queue][giveback_list] : enqueue_packet.head;

  assign enqueue_descriptor = '{
          tail: enqueue_packet.tail,
          cells: enqueue_packet.cells,
          bytes: enqueue_packet.bytes,
          src_adapter: enqueue_packet.src_adapter,
          multicast: enqueue_packet.multicast,
          mc_group: enqueue_packet.mc_group,
          fanout: enqueue_fanout
      };

  // Head of the list whose turn it is
  assign popped_list = pop_list[pop_queue];
  assign pop_slot    = head[pop_queue][popped_list];

  // Catch an append behind the packet being popped, since the RAM returns old data
  assign pop_forward = enqueue_append && (enqueue_queue == pop_queue) && (enqueue_list == popped_list) &&
      (tail[pop_queue][popped_list] == pop_slot);

  bvx_ram_1r1w #(
    .DEPTH(EGR_SLOTS),
    .WIDTH(DESCRIPTOR_W),
    .READ_LATENCY(1)
  ) u_descriptor (
    .clk(clk),
    .rst_n(rst_n),
    .write(enqueue && enqueue_first),
    .write_address(enqueue_packet.head),
    .write_data(enqueue_descriptor),
    .read(pop),
    .read_address(pop_slot),
    .read_data(read_descriptor)
  );

  // Packet links per local lane, since a multicast packet sits in the queues of several lanes
  bvx_ram_1r1w #(
    .DEPTH(NUM_LANES * EGR_SLOTS),
    .WIDTH(ESLOT_W),
    .READ_LATENCY(1)
  ) u_packet_next (
    .clk(clk),
    .rst_n(rst_n),
    .write(next_write),
    .write_address(next_write_address),
    .write_data(next_write_data),
    .read(pop),
    .read_address({pop_queue[EQUEUE_W-1:CLASS_W], pop_slot}),
    .read_data(read_next)
  );

  // Read stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid        <= 1'b0;
      stage_queue        <= '0;
      stage_list         <= 1'b0;
      stage_slot         <= '0;
      stage_last         <= 1'b0;
      stage_forward      <= 1'b0;
      stage_forward_slot <= '0;
    end else begin
      stage_valid        <= pop;
      stage_queue        <= pop_queue;
      stage_list         <= popped_list;
      stage_slot         <= pop_slot;
      stage_last         <= (packets[pop_queue] <= ECOUNT_W'(2)) && !pop_forward;
      stage_forward      <= pop_forward;
      stage_forward_slot <= enqueue_packet.head;
    end
  end

  assign stage_next = stage_forward ? stage_forward_slot : read_next;
  assign popped_valid = stage_valid;

  assign popped_packet = '{
          head: stage_slot,
          tail: read_descriptor.tail,
          cells: read_descriptor.cells,
          bytes: read_descriptor.bytes,
          src_adapter: read_descriptor.src_adapter,
          dst_lane: stage_queue[EQUEUE_W-1:CLASS_W],
          tclass: stage_queue[CLASS_W-1:0],
          multicast: read_descriptor.multicast,
          mc_group: read_descriptor.mc_group
      };

  assign popped_fanout = read_descriptor.fanout;

  // List heads and tails, turn and packet counts
  for (genvar index = 0; index < NUM_EQUEUES; index++) begin : g_queue
    logic queue_enqueue;
    logic queue_pop;
    logic queue_free;
    logic queue_giveback;
    logic queue_stage;

    assign queue_enqueue  = enqueue && (enqueue_queue == EQUEUE_W'(index));
    assign queue_pop      = pop && (pop_queue == EQUEUE_W'(index));
    assign queue_free     = slot_free && (slot_free_queue == EQUEUE_W'(index));
    assign queue_giveback = giveback && (giveback_queue == EQUEUE_W'(index));
    assign queue_stage    = stage_valid && !stage_last && (stage_queue == EQUEUE_W'(index));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head[index]        <= '0;
        tail[index]        <= '0;
        packets[index]     <= '0;
        pop_list[index]    <= 1'b0;
        queue_slots[index] <= '0;
      end else begin
        if (queue_stage) head[index][stage_list] <= stage_next;
        if (queue_enqueue) begin
          tail[index][enqueue_list] <= enqueue_packet.head;
          if (packets[index] <= ECOUNT_W'(1)) head[index][enqueue_list] <= enqueue_packet.head;
        end
        if (queue_giveback) begin
          head[index][giveback_list] <= giveback_slot;
          if (packets[index] <= ECOUNT_W'(1)) tail[index][giveback_list] <= giveback_slot;
        end
        if (queue_pop || queue_giveback) pop_list[index] <= !pop_list[index];
        packets[index] <= packets[index] + ECOUNT_W'(queue_enqueue) - ECOUNT_W'(queue_pop) + ECOUNT_W'(queue_giveback);
        queue_slots[index] <= queue_slots[index] + (queue_enqueue ? ECOUNT_W'(enqueue_packet.cells) : '0) -
            ECOUNT_W'(queue_free);
      end
    end

    assign nonempty[index] = (packets[index] != '0);
  end

endmodule

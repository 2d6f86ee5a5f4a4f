// Local multicast replication

module bvx_eoq_replicate
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 enable,
  input logic [NUM_LANES-1:0] port_lanes,

  // Whole packet from reassembly
  input  logic           packet_valid,
  output logic           packet_ready,
  input  egress_packet_t packet,
  input  logic           drop,

  // Cycle taken by a hand-back, which also writes the packet links
  input logic hold,

  // Lane set of the packet's group
         bvx_table_if.reader    lane_table,

  // Packet or copy toward the queues
  output logic                  enqueue,
  output logic                  enqueue_first,
  output egress_packet_t        enqueue_packet,
  output logic [REFCOUNT_W-1:0] enqueue_fanout,

  // Multicast packet dropped or with no local reader
  output logic                  drop_valid,
  input  logic                  drop_ready,
  output logic [   ESLOT_W-1:0] drop_head,
  output logic [CELL_INDEX_W:0] drop_cells
);

  logic                  accept;
  logic                  drop_now;
  logic                  lookup;
  logic                  copying;
  logic                  first_copy;
  egress_packet_t        held;
  logic [ NUM_LANES-1:0] lanes_found;
  logic [REFCOUNT_W-1:0] lanes_counted;
  logic [ NUM_LANES-1:0] lanes_left;
  logic [REFCOUNT_W-1:0] fanout;
  logic [    LANE_W-1:0] copy_lane;
  logic                  copy;
  logic                  copy_last;

  // Take a packet only with no replication or drop under way
  assign packet_ready = enable && !hold && !lookup && !copying && !drop_valid;
  assign accept = packet_valid && packet_ready;

  // Look up the group of a multicast packet that is kept
  assign drop_now           = accept && packet.multicast && drop;
  assign lane_table.read    = accept && packet.multicast && !drop;
  assign lane_table.address = packet.mc_group;

  always_comb begin
    lanes_found   = lane_table.data & port_lanes;
    lanes_counted = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lanes_counted = lanes_counted + REFCOUNT_W'(lanes_found[lane]);
    end
  end

  // Copy to the lowest lane left, one per cycle
  always_comb begin
    copy_lane = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (lanes_left[lane]) copy_lane = LANE_W'(lane);
    end
  end

  assign copy      = copying && !hold;
  assign copy_last = ((lanes_left & (lanes_left - 1'b1)) == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup     <= 1'b0;
      copying    <= 1'b0;
      first_copy <= 1'b0;
      lanes_left <= '0;
      fanout     <= '0;
      drop_valid <= 1'b0;
    end else begin
      lookup <= lane_table.read;
      if (lookup) begin
        copying    <= (lanes_found != '0);
        first_copy <= 1'b1;
        lanes_left <= lanes_found;
        fanout     <= lanes_counted;
        drop_valid <= (lanes_found == '0);
      end else begin
        if (copy) begin
          lanes_left[copy_lane] <= 1'b0;
          first_copy            <= 1'b0;
          if (copy_last) copying <= 1'b0;
        end
        if (drop_now) drop_valid <= 1'b1;
        else if (drop_ready) drop_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && packet.multicast) held <= packet;
  end

  assign drop_head  = held.head;
  assign drop_cells = held.cells;

  // Pass unicast packets straight through
  assign enqueue        = (accept && !packet.multicast) || copy;
  assign enqueue_first  = !copying || first_copy;

  always_comb begin
    enqueue_packet = packet;
    if (copying) begin
      enqueue_packet          = held;
      enqueue_packet.dst_lane = copy_lane;
    end
  end

  assign enqueue_fanout = copying ? fanout : REFCOUNT_W'(1);

endmodule

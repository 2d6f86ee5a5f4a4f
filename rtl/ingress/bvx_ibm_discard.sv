// Dropped chain release

module bvx_ibm_discard
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  logic               link_valid,
  input  logic [ISLOT_W-1:0] link_from,
  input  logic [ISLOT_W-1:0] link_to,
  input  logic               drop_valid,
  input  logic [ISLOT_W-1:0] drop_head,
  input  logic [ISLOT_W-1:0] drop_second,
  input  logic [ISLOT_W-1:0] drop_third,
  input  logic [ISLOT_W-1:0] drop_tail,
  input  logic [CELLS_W-1:0] drop_cells,
  input  logic [CLASS_W-1:0] drop_class,
  input  logic [ LANE_W-1:0] drop_lane,
  output logic               drop_ready,
  output logic               free_valid,
  output logic [ISLOT_W-1:0] free_slot,
  output logic [CLASS_W-1:0] free_class,
  output logic [ LANE_W-1:0] free_lane
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // Headroom for the packet ends already in the host pipeline
  localparam int unsigned HEADROOM = 6;

  typedef struct packed {
    logic [ISLOT_W-1:0] head;
    logic [ISLOT_W-1:0] second;
    logic [ISLOT_W-1:0] third;
    logic [ISLOT_W-1:0] tail;
    logic [CELLS_W-1:0] cells;
    logic [CLASS_W-1:0] tclass;
    logic [LANE_W-1:0]  lane;
  } chain_t;

  chain_t               incoming;
  chain_t               waiting;
  logic   [CLASS_W-1:0] walking_class;
  logic   [ LANE_W-1:0] walking_lane;
  logic                 waiting_valid;
  logic                 push_ready;
  logic   [COUNT_W-1:0] count;
  logic                 start;
  logic                 busy;
  logic   [ISLOT_W-1:0] chain_slot;
  logic                 chain_last;

  // Queue dropped chains
  assign incoming = '{
          head: drop_head,
          second: drop_second,
          third: drop_third,
          tail: drop_tail,
          cells: drop_cells,
          tclass: drop_class,
          lane: drop_lane
      };

  bvx_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(chain_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(drop_valid && (drop_cells != '0)),
      .in_ready(push_ready),
      .in_data(incoming),
      .out_valid(waiting_valid),
      .out_ready(start),
      .out_data(waiting),
      .count(count)
  );

  assign drop_ready = (count < COUNT_W'(DEPTH - HEADROOM));

  // Walk one chain at a time, one cell per cycle
  assign start = waiting_valid && !busy;

  bvx_ibm_chain u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .link_valid(link_valid),
      .link_from(link_from),
      .link_to(link_to),
      .start(start),
      .start_head(waiting.head),
      .start_second(waiting.second),
      .start_third(waiting.third),
      .start_tail(waiting.tail),
      .start_cells(waiting.cells),
      .advance(1'b1),
      .busy(busy),
      .slot(chain_slot),
      .last(chain_last)
  );

  // Release the walked slot, with the class and lane of its chain
  always_ff @(posedge clk) begin
    if (start) begin
      walking_class <= waiting.tclass;
      walking_lane  <= waiting.lane;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_slot  <= '0;
      free_class <= '0;
      free_lane  <= '0;
    end else begin
      free_valid <= start || busy;
      free_slot  <= start ? waiting.head : chain_slot;
      free_class <= start ? waiting.tclass : walking_class;
      free_lane  <= start ? waiting.lane : walking_lane;
    end
  end

endmodule

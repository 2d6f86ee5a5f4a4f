// Cell chain reader

module bvx_ibm_chain
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  logic               link_valid,
  input  logic [ISLOT_W-1:0] link_from,
  input  logic [ISLOT_W-1:0] link_to,
  input  logic               start,
  input  logic [ISLOT_W-1:0] start_head,
  input  logic [ISLOT_W-1:0] start_second,
  input  logic [ISLOT_W-1:0] start_third,
  input  logic [ISLOT_W-1:0] start_tail,
  input  logic [CELLS_W-1:0] start_cells,
  input  logic               advance,
  output logic               busy,
  output logic [ISLOT_W-1:0] slot,
  output logic               last
);

  localparam int unsigned AHEAD = 3;

  logic [CELLS_W-1:0]              remaining;
  logic [  AHEAD-1:0][ISLOT_W-1:0] known;
  logic [        1:0]              held;
  logic [ISLOT_W-1:0]              tail;
  logic [        1:0]              flight;
  logic [        1:0]              flight_tail;
  logic [CELLS_W-1:0]              request_cells;
  logic                            request;
  logic                            tail_due;
  logic                            next_read;
  logic [ISLOT_W-1:0]              next_address;
  logic [ISLOT_W-1:0]              next_data;
  logic [ISLOT_W-1:0]              arriving;
  logic [        1:0]              held_after_pop;
  logic [  AHEAD-1:0][ISLOT_W-1:0] known_after_pop;

  // Next pointers, cell i holds cell i+3. The macro pins are registered, so a read
  // answers two cycles after its request and lands in the known list one cycle later.
  bvx_ram_1r1w #(
      .DEPTH(ING_SLOTS),
      .WIDTH(ISLOT_W),
      .READ_LATENCY(1),
      .PIN_FLOPS(1'b1)
  ) u_next (
      .clk(clk),
      .rst_n(rst_n),
      .write(link_valid),
      .write_address(link_from),
      .write_data(link_to),
      .read(next_read),
      .read_address(next_address),
      .read_data(next_data)
  );

  assign busy          = (remaining != '0);
  assign slot          = known[0];
  assign last          = (remaining == CELLS_W'(1));

  // Read the pointer three cells ahead, or take the tail when that cell is the last
  assign request       = start || (busy && advance);
  assign request_cells = start ? start_cells : remaining;
  assign next_read     = request && (request_cells >= CELLS_W'(5));
  assign tail_due      = request && (request_cells == CELLS_W'(4));
  assign next_address  = start ? start_head : known[0];

  assign arriving      = flight_tail[1] ? tail : next_data;

  // Pop the issued pointer
  always_comb begin
    held_after_pop  = held;
    known_after_pop = known;
    if (busy && advance) begin
      held_after_pop = held - 2'd1;
      for (int index = 0; index < AHEAD - 1; index++) known_after_pop[index] = known[index+1];
    end
  end

  // Follow requests to their answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight      <= '0;
      flight_tail <= '0;
    end else begin
      flight      <= {flight[0], next_read || tail_due};
      flight_tail <= {flight_tail[0], tail_due};
    end
  end

  // Keep up to three known pointers in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      held      <= '0;
      known     <= '0;
      tail      <= '0;
    end else if (start) begin
      remaining <= start_cells - CELLS_W'(1);
      held      <= (start_cells >= CELLS_W'(3)) ? 2'd2 : 2'(start_cells - CELLS_W'(1));
      known[0]  <= start_second;
      known[1]  <= start_third;
      tail      <= start_tail;
    end else begin
      if (busy && advance) remaining <= remaining - CELLS_W'(1);
      held  <= held_after_pop + 2'(flight[1]);
      known <= known_after_pop;
      if (flight[1]) known[held_after_pop] <= arriving;
    end
  end

endmodule

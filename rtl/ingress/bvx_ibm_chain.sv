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
  input  logic [ISLOT_W-1:0] start_tail,
  input  logic [CELLS_W-1:0] start_cells,
  input  logic               advance,
  output logic               busy,
  output logic [ISLOT_W-1:0] slot,
  output logic               last
);

  logic [CELLS_W-1:0] remaining;
  logic [ISLOT_W-1:0] front;
  logic [ISLOT_W-1:0] behind;
  logic [ISLOT_W-1:0] tail;
  logic [        1:0] held;
  logic               pending;
  logic               tail_due;
  logic               from_tail;
  logic [ISLOT_W-1:0] arriving;
  logic               next_read;
  logic [ISLOT_W-1:0] next_address;
  logic [ISLOT_W-1:0] next_data;
  logic [        1:0] held_after_pop;
  logic [ISLOT_W-1:0] front_after_pop;

  // Next pointers, cell i holds cell i+2
  bvx_ram_1r1w #(
      .DEPTH(ING_SLOTS),
      .WIDTH(ISLOT_W),
      .READ_LATENCY(1)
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

  assign busy = (remaining != '0);
  assign slot = front;
  assign last = (remaining == CELLS_W'(1));

  // Read the pointer two cells ahead, or take the tail when that cell is the last
  always_comb begin
    next_read    = 1'b0;
    tail_due     = 1'b0;
    next_address = start_head;
    if (start) begin
      next_read    = (start_cells >= CELLS_W'(4));
      tail_due     = (start_cells == CELLS_W'(3));
      next_address = start_head;
    end else if (busy && advance) begin
      next_read    = (remaining >= CELLS_W'(4));
      tail_due     = (remaining == CELLS_W'(3));
      next_address = front;
    end
  end

  assign arriving = from_tail ? tail : next_data;

  // Pop the issued pointer
  always_comb begin
    held_after_pop  = held;
    front_after_pop = front;
    if (busy && advance) begin
      held_after_pop  = held - 2'd1;
      front_after_pop = behind;
    end
  end

  // Keep up to two known pointers in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      held      <= '0;
      pending   <= 1'b0;
      from_tail <= 1'b0;
      front     <= '0;
      behind    <= '0;
      tail      <= '0;
    end else if (start) begin
      remaining <= start_cells - CELLS_W'(1);
      held      <= (start_cells >= CELLS_W'(2)) ? 2'd1 : 2'd0;
      front     <= start_second;
      tail      <= start_tail;
      pending   <= next_read || tail_due;
      from_tail <= tail_due;
    end else begin
      if (busy && advance) remaining <= remaining - CELLS_W'(1);
      pending   <= next_read || tail_due;
      from_tail <= tail_due;
      held      <= held_after_pop + 2'(pending);
      front     <= front_after_pop;
      behind    <= behind;
      if (pending) begin
        if (held_after_pop == 2'd0) front <= arriving;
        else behind <= arriving;
      end
    end
  end

endmodule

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
  input  logic [CELLS_W-1:0] start_cells,
  input  logic               advance,
  output logic               busy,
  output logic [ISLOT_W-1:0] slot,
  output logic               last
);

  logic [CELLS_W-1:0] remaining;
  logic [ISLOT_W-1:0] front;
  logic [ISLOT_W-1:0] behind;
  logic [        1:0] held;
  logic               pending;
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

  // Read the pointer two cells ahead
  always_comb begin
    next_read    = 1'b0;
    next_address = start_head;
    if (start) begin
      next_read    = (start_cells >= CELLS_W'(3));
      next_address = start_head;
    end else if (busy && advance) begin
      next_read    = (remaining >= CELLS_W'(3));
      next_address = front;
    end
  end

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
      front     <= '0;
      behind    <= '0;
    end else if (start) begin
      remaining <= start_cells - CELLS_W'(1);
      held      <= (start_cells >= CELLS_W'(2)) ? 2'd1 : 2'd0;
      front     <= start_second;
      pending   <= (start_cells >= CELLS_W'(3));
    end else begin
      if (busy && advance) remaining <= remaining - CELLS_W'(1);
      pending <= next_read;
      held    <= held_after_pop + 2'(pending);
      front   <= front_after_pop;
      behind  <= behind;
      if (pending) begin
        if (held_after_pop == 2'd0) front <= next_data;
        else behind <= next_data;
      end
    end
  end

endmodule

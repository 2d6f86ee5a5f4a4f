// Credit table model for the balance proof

module bvx_vca_table
  import bvx_pkg::*;
#(
  parameter int unsigned WIDTH = 24,
  parameter int unsigned READERS = 2
) (
  input  logic                               clk,
  input  logic                               rst_n,
  output logic                               init_done,
  input  logic                               write,
  input  logic [IQUEUE_W-1:0]                write_queue,
  input  logic [WIDTH-1:0]                   write_data,
  input  logic [READERS-1:0][IQUEUE_W-1:0]   read_queue_next,
  output logic [READERS-1:0][WIDTH-1:0]      value_s2,
  output logic [READERS-1:0][WIDTH-1:0]      value_s3
);

  localparam int unsigned ENQUEUED_W = 2 * TOTAL_W + 1 + ADAPTER_W + LANE_W;
  localparam int unsigned SENT_W = 2 * TOTAL_W + 16;

  // Totals of a queue that has seen no write, chosen by the harness
  logic [TOTAL_W-1:0] start_bytes;
  logic [TOTAL_W-1:0] start_cells;
  logic [WIDTH-1:0]   start_value;

  assign start_bytes = bvx_formal_vca_balance.start_bytes;
  assign start_cells = bvx_formal_vca_balance.start_cells;

  logic                ram_write;
  logic [IQUEUE_W-1:0] watch;
  logic [WIDTH-1:0]    watched;
  logic                written;

  assign watch = bvx_formal_vca_balance.watch;

  // Lay the start totals out in the entry of each table
  always_comb begin
    start_value = '0;
    if (WIDTH == ENQUEUED_W) begin
      start_value = WIDTH'({start_bytes, 1'b0, start_cells, {(ADAPTER_W + LANE_W) {1'b0}}});
    end else if (WIDTH == SENT_W) begin
      start_value = WIDTH'({start_cells, start_bytes, 16'd0});
    end else if (WIDTH == 3 * TOTAL_W) begin
      start_value = WIDTH'({start_bytes, start_cells, start_bytes});
    end else if (WIDTH == 2 * TOTAL_W && READERS == 6) begin
      start_value = WIDTH'({start_cells, start_bytes});
    end else if (WIDTH == 2 * TOTAL_W && READERS == 7) begin
      start_value = WIDTH'({start_bytes, start_bytes});
    end else if (WIDTH == TOTAL_W) begin
      start_value = WIDTH'(start_bytes);
    end
  end

  // Finish clearing one cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= 1'b1;
  end

  assign ram_write = write && init_done;

  // Keep only the entry of the watched queue. Reads of any other queue return a free value.
  always_ff @(posedge clk) begin
    if (ram_write && write_queue == watch) watched <= write_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) written <= 1'b0;
    else if (ram_write && write_queue == watch) written <= 1'b1;
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic [IQUEUE_W-1:0] queue_s0;
    logic [IQUEUE_W-1:0] queue_s1;
    logic [IQUEUE_W-1:0] queue_s2;
    logic [IQUEUE_W-1:0] queue_s3;
    // Left undriven, so that the proof script makes them free in every cycle
    logic [WIDTH-1:0]    other_s2;
    logic [WIDTH-1:0]    other_s3;

    always_ff @(posedge clk) begin
      queue_s0 <= read_queue_next[reader];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_s1 <= '0;
        queue_s2 <= '0;
        queue_s3 <= '0;
      end else begin
        queue_s1 <= queue_s0;
        queue_s2 <= queue_s1;
        queue_s3 <= queue_s2;
      end
    end

    // Return the value after every write up to and including this cycle
    assign value_s2[reader] = (ram_write && write_queue == queue_s2) ? write_data
                              : (queue_s2 != watch) ? other_s2 : written ? watched : start_value;
    assign value_s3[reader] = (ram_write && write_queue == queue_s3) ? write_data
                              : (queue_s3 != watch) ? other_s3 : written ? watched : start_value;
  end

endmodule

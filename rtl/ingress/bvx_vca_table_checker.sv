// Credit table forwarding checker

module bvx_vca_table_checker
  import bvx_pkg::*;
#(
  parameter int unsigned WIDTH = 24,
  parameter int unsigned READERS = 2
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic                             init_done,
  input logic                             ram_write,
  input logic [IQUEUE_W-1:0]              ram_write_queue,
  input logic [WIDTH-1:0]                 ram_write_data,
  input logic [READERS-1:0][IQUEUE_W-1:0] read_queue_next,
  input logic [READERS-1:0][WIDTH-1:0]    value_s2,
  input logic [READERS-1:0][WIDTH-1:0]    value_s3
);

  // Keep every written value in a plain array, zero until the first write after reset
  logic [WIDTH-1:0]       shadow[NUM_IQUEUES];
  logic [NUM_IQUEUES-1:0] written;
  logic [WIDTH-1:0]       stored[NUM_IQUEUES];

  always_ff @(posedge clk) begin
    if (ram_write) shadow[ram_write_queue] <= ram_write_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (ram_write) written[ram_write_queue] <= 1'b1;
  end

  // Check only reads made after the clearing ended. Lanes start later still, so a read of a row
  // that was not yet clear is never used.
  logic [2:0] cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) cleared <= '0;
    else cleared <= {cleared[1:0], init_done};
  end

  for (genvar entry = 0; entry < NUM_IQUEUES; entry++) begin : g_entry
    assign stored[entry] = written[entry] ? shadow[entry] : '0;
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic [IQUEUE_W-1:0] queue_s0;
    logic [IQUEUE_W-1:0] queue_s1;
    logic [IQUEUE_W-1:0] queue_s2;
    logic [IQUEUE_W-1:0] queue_s3;
    logic [WIDTH-1:0]    expect_s2;
    logic [WIDTH-1:0]    expect_s3;

    always_ff @(posedge clk) begin
      queue_s0 <= read_queue_next[reader];
      queue_s1 <= queue_s0;
      queue_s2 <= queue_s1;
      queue_s3 <= queue_s2;
    end

    // Expect the value after every write up to and including this cycle
    assign expect_s2 = (ram_write && ram_write_queue == queue_s2) ? ram_write_data : stored[queue_s2];
    assign expect_s3 = (ram_write && ram_write_queue == queue_s3) ? ram_write_data : stored[queue_s3];

    // Idle lanes may read past the last queue, where nothing is defined
    a_forward_s2 :
    assert property (@(posedge clk) disable iff (!rst_n || !cleared[1])
      queue_s2 < IQUEUE_W'(NUM_IQUEUES) |-> value_s2[reader] == expect_s2);

    a_forward_s3 :
    assert property (@(posedge clk) disable iff (!rst_n || !cleared[2])
      queue_s3 < IQUEUE_W'(NUM_IQUEUES) |-> value_s3[reader] == expect_s3);
  end

endmodule

bind bvx_vca_table bvx_vca_table_checker #(
  .WIDTH(WIDTH),
  .READERS(READERS)
) u_table_checker (
  .clk(clk),
  .rst_n(rst_n),
  .init_done(init_done),
  .ram_write(ram_write),
  .ram_write_queue(ram_write_queue),
  .ram_write_data(ram_write_data),
  .read_queue_next(read_queue_next),
  .value_s2(value_s2),
  .value_s3(value_s3)
);

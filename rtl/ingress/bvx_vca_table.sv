// Credit table with one copy per reader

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
  input  logic [READERS-1:0][IQUEUE_W-1:0]   read_queue,
  output logic [READERS-1:0][WIDTH-1:0]      value_s2,
  output logic [READERS-1:0][WIDTH-1:0]      value_s3
);

  logic                ram_write;
  logic [IQUEUE_W-1:0] ram_write_queue;
  logic [WIDTH-1:0]    ram_write_data;
  logic [IQUEUE_W-1:0] init_queue;
  logic                last_valid;
  logic [IQUEUE_W-1:0] last_queue;
  logic [WIDTH-1:0]    last_data;

  // Clear every entry after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_queue <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      init_queue <= init_queue + 1'b1;
      init_done  <= (init_queue == IQUEUE_W'(NUM_IQUEUES - 1));
    end
  end

  assign ram_write       = !init_done || write;
  assign ram_write_queue = init_done ? write_queue : init_queue;
  assign ram_write_data  = init_done ? write_data : '0;

  // Remember the write that the array hides from a read in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_queue <= '0;
      last_data  <= '0;
    end else begin
      last_valid <= ram_write;
      last_queue <= ram_write_queue;
      last_data  <= ram_write_data;
    end
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic [WIDTH-1:0]    ram_data;
    logic [IQUEUE_W-1:0] queue_s1;
    logic [IQUEUE_W-1:0] queue_s2;
    logic [IQUEUE_W-1:0] queue_s3;
    logic [WIDTH-1:0]    value_s1;
    logic [WIDTH-1:0]    data_s2;
    logic [WIDTH-1:0]    data_s3;

    bvx_ram_1r1w #(
      .DEPTH(NUM_IQUEUES),
      .WIDTH(WIDTH),
      .READ_LATENCY(1)
    ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .write(ram_write),
      .write_address(ram_write_queue),
      .write_data(ram_write_data),
      .read(1'b1),
      .read_address(read_queue[reader]),
      .read_data(ram_data)
    );

    // Track the read address down the pipeline
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_s1 <= '0;
        queue_s2 <= '0;
        queue_s3 <= '0;
      end else begin
        queue_s1 <= read_queue[reader];
        queue_s2 <= queue_s1;
        queue_s3 <= queue_s2;
      end
    end

    // Forward the write of this cycle and of the cycle before
    always_comb begin
      if (ram_write && ram_write_queue == queue_s1) value_s1 = ram_write_data;
      else if (last_valid && last_queue == queue_s1) value_s1 = last_data;
      else value_s1 = ram_data;
    end

    always_ff @(posedge clk) begin
      data_s2 <= value_s1;
      data_s3 <= value_s2[reader];
    end

    // Forward the write of this cycle in later stages
    assign value_s2[reader] = (ram_write && ram_write_queue == queue_s2) ? ram_write_data : data_s2;
    assign value_s3[reader] = (ram_write && ram_write_queue == queue_s3) ? ram_write_data : data_s3;
  end

endmodule

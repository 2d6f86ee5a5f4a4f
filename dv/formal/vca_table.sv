// Credit table proof harness

module bvx_formal_vca_table
  import bvx_pkg::*;
#(
  parameter int unsigned WIDTH = 24,
  parameter int unsigned READERS = 2
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               write,
  input logic [IQUEUE_W-1:0]                write_queue,
  input logic [WIDTH-1:0]                   write_data,
  input logic [READERS-1:0][IQUEUE_W-1:0]   read_queue_next,
  input logic [IQUEUE_W-1:0]                watch
);

  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (NUM_IQUEUES + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;
  localparam int unsigned TILE_ROW_W = IQUEUE_W - TILE_ADDR_W;
  localparam int unsigned PIN_GROUP = 16;
  localparam int unsigned PIN_GROUPS = (ROWS * COLUMNS + PIN_GROUP - 1) / PIN_GROUP;
  localparam int unsigned DATA_GROUPS = (ROWS + PIN_GROUP - 1) / PIN_GROUP;

  logic                               init_done;
  logic [READERS-1:0][WIDTH-1:0]      value_s2;
  logic [READERS-1:0][WIDTH-1:0]      value_s3;
  logic                               started = 1'b0;
  logic [IQUEUE_W-1:0]                watch_last;
  logic                               watch_write;
  logic [WIDTH-1:0]                   stored;
  logic [WIDTH-1:0]                   stored_before;
  logic                               written_last;
  logic [PADDED_W-1:0]                tile_expect;

  bvx_vca_table #(
    .WIDTH(WIDTH),
    .READERS(READERS)
  ) u_table (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .write(write),
    .write_queue(write_queue),
    .write_data(write_data),
    .read_queue_next(read_queue_next),
    .value_s2(value_s2),
    .value_s3(value_s3)
  );

  // Start in reset and watch one queue chosen by the solver
  always_ff @(posedge clk) begin
    started    <= 1'b1;
    watch_last <= watch;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (watch == watch_last);
    assume (watch < IQUEUE_W'(NUM_IQUEUES));
    assume (write_queue < IQUEUE_W'(NUM_IQUEUES));
  end

  // Keep the value of the watched queue after every write, zero after reset
  assign watch_write = u_table.ram_write && (u_table.ram_write_queue == watch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored        <= '0;
      stored_before <= '0;
      written_last  <= 1'b0;
    end else begin
      written_last <= watch_write;
      if (watch_write) begin
        stored        <= write_data;
        stored_before <= stored;
      end
    end
  end

  // The tiles lag the last write by one cycle
  assign tile_expect = PADDED_W'(written_last ? stored_before : stored);

  // Clearing ends before the first write and never starts again
  always_comb begin
    if (started && rst_n && init_done) begin
      assert (!u_table.init_write);
      assert (!u_table.init_tail);
    end
    if (started && rst_n && !init_done) assert (!u_table.ram_write);
    if (started && rst_n && !u_table.init_write) assert (u_table.init_tail || init_done);
    if (started && rst_n && !init_done) begin
      assert (stored == '0);
      assert (!written_last);
      assert (!u_table.last_valid);
      assert (!u_table.older_valid);
    end
  end

  // Rows are clear up to the address that the copies wrote last
  logic [TILE_ADDR_W-1:0] watch_address;
  logic                   watch_clear;

  assign watch_address = watch[TILE_ADDR_W-1:0];
  assign watch_clear   = u_table.init_write ? ({1'b0, watch_address} + 1'b1 < {1'b0, u_table.init_address})
                                            : (!u_table.init_tail || watch_address != TILE_ADDR_W'(TILE_DEPTH - 1));

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic [IQUEUE_W-1:0] queue_s0;
    logic [IQUEUE_W-1:0] queue_s1;
    logic [IQUEUE_W-1:0] queue_s2;
    logic [IQUEUE_W-1:0] queue_s3;
    logic [2:0]          cleared;

    always_ff @(posedge clk) begin
      queue_s0 <= read_queue_next[reader];
      queue_s1 <= queue_s0;
      queue_s2 <= queue_s1;
      queue_s3 <= queue_s2;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) cleared <= '0;
      else cleared <= {cleared[1:0], init_done};
    end

    // A read of the watched queue returns the value after every write up to this cycle
    always_comb begin
      if (started && rst_n && cleared[1] && queue_s2 == watch) begin
        assert (value_s2[reader] == (watch_write ? write_data : stored));
      end
      if (started && rst_n && cleared[2] && queue_s3 == watch) begin
        assert (value_s3[reader] == (watch_write ? write_data : stored));
      end
    end

    // Tie the pin flops of each reader to the write they carry, so that induction holds
    for (genvar row = 0; row < ROWS; row++) begin : g_row_pins
      always_comb begin
        if (started && rst_n) begin
          assert (u_table.g_reader[reader].row_write[row]
                  == (u_table.init_tail || (u_table.last_valid
                      && u_table.last_queue[IQUEUE_W-1:TILE_ADDR_W] == TILE_ROW_W'(row))));
        end
      end
    end

    for (genvar group = 0; group < PIN_GROUPS; group++) begin : g_address_pins
      always_comb begin
        if (started && rst_n && u_table.last_valid) begin
          assert (u_table.g_reader[reader].pin_write_address[group] == u_table.last_queue[TILE_ADDR_W-1:0]);
        end
        if (started && rst_n && u_table.init_tail) begin
          assert (u_table.g_reader[reader].pin_write_address[group] == u_table.init_address - 1'b1);
        end
      end
    end

    for (genvar group = 0; group < DATA_GROUPS; group++) begin : g_data_pins
      always_comb begin
        if (started && rst_n && u_table.last_valid) begin
          assert (u_table.g_reader[reader].pin_write_data[group] == PADDED_W'(u_table.last_data));
        end
        if (started && rst_n && u_table.init_tail) begin
          assert (u_table.g_reader[reader].pin_write_data[group] == '0);
        end
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        always_comb begin
          if (started && rst_n && (init_done || watch_clear) && watch[IQUEUE_W-1:TILE_ADDR_W] == row) begin
            assert (u_table.g_reader[reader].g_row[row].g_column[column].u_tile.memory[watch_address]
                    == tile_expect[column*TILE_WIDTH+:TILE_WIDTH]);
          end
        end
      end
    end
  end

  // Reach a read of the watched queue that the tiles answer, behind a write to another queue
  always_comb begin
    if (started && rst_n) begin
      cover (g_reader[0].cleared[1] && g_reader[0].queue_s2 == watch && stored != '0 && !watch_write
             && !u_table.last_valid && !u_table.older_valid);
    end
  end

endmodule

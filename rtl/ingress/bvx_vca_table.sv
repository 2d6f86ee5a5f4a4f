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
  input  logic [READERS-1:0][IQUEUE_W-1:0]   read_queue_next,
  output logic [READERS-1:0][WIDTH-1:0]      value_s2,
  output logic [READERS-1:0][WIDTH-1:0]      value_s3
);

  // Register-file tiles, rows by depth and columns by width
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (NUM_IQUEUES + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned ROW_W = IQUEUE_W - TILE_ADDR_W;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

  // Macros that one pin flop may drive
  localparam int unsigned PIN_GROUP = 16;
  localparam int unsigned PIN_GROUPS = (ROWS * COLUMNS + PIN_GROUP - 1) / PIN_GROUP;
  localparam int unsigned DATA_GROUPS = (ROWS + PIN_GROUP - 1) / PIN_GROUP;

  function automatic logic [PADDED_W-1:0] padded(logic [WIDTH-1:0] value);
    padded = '0;
    padded[WIDTH-1:0] = value;
  endfunction

  if (IQUEUE_W <= TILE_ADDR_W) begin : g_too_small
    $error("bvx_vca_table needs more than one register-file row");
  end

  logic                   ram_write;
  logic [IQUEUE_W-1:0]    ram_write_queue;
  logic [WIDTH-1:0]       ram_write_data;
  logic [TILE_ADDR_W-1:0] init_address;
  logic                   init_write;
  logic                   init_tail;
  logic                   last_valid;
  logic [IQUEUE_W-1:0]    last_queue;
  logic [WIDTH-1:0]       last_data;
  logic                   older_valid;
  logic [IQUEUE_W-1:0]    older_queue;
  logic [WIDTH-1:0]       older_data;

  // Clear every row at once after reset, one word per cycle. Done rises once the copies have
  // made their last clearing write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_address <= '0;
      init_write   <= 1'b1;
      init_tail    <= 1'b0;
      init_done    <= 1'b0;
    end else begin
      init_tail <= init_write;
      if (init_write) begin
        init_address <= init_address + 1'b1;
        if (init_address == TILE_ADDR_W'(TILE_DEPTH - 1)) init_write <= 1'b0;
      end
      if (init_tail && !init_write) init_done <= 1'b1;
    end
  end

  assign ram_write       = write && init_done;
  assign ram_write_queue = write_queue;
  assign ram_write_data  = write_data;

  // Remember the two writes that the copies have not yet made when a read is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid  <= 1'b0;
      older_valid <= 1'b0;
    end else begin
      last_valid  <= ram_write;
      older_valid <= last_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_queue  <= ram_write_queue;
    last_data   <= ram_write_data;
    older_queue <= last_queue;
    older_data  <= last_data;
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic [ROWS-1:0]                         row_write;
    logic [ROWS-1:0]                         row_read;
    logic [PIN_GROUPS-1:0][TILE_ADDR_W-1:0]  pin_write_address;
    logic [PIN_GROUPS-1:0][TILE_ADDR_W-1:0]  pin_read_address;
    logic [DATA_GROUPS-1:0][PADDED_W-1:0]    pin_write_data;
    logic [ROW_W-1:0]                        row_s1;
    // Padding columns are written as zeros and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_W-1:0]                     row_data[ROWS];
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WIDTH-1:0]                        ram_data;
    logic [IQUEUE_W-1:0]                     queue_s0;
    logic [IQUEUE_W-1:0]                     queue_s1;
    logic [IQUEUE_W-1:0]                     queue_s2;
    logic [IQUEUE_W-1:0]                     queue_s3;
    logic [WIDTH-1:0]                        value_s1;
    logic [WIDTH-1:0]                        data_s2;
    logic [WIDTH-1:0]                        data_s3;

    // Decode the row enables before their flops, one flop per row and copy, so that every
    // macro pin is driven by a flop with no logic between. Synthesis leaves nets that end at
    // macro pins unbuffered, so the address and data flops are copied per group of macros.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        row_write <= '0;
        row_read  <= '0;
      end else begin
        for (int row = 0; row < ROWS; row++) begin
          row_write[row] <= init_write || (ram_write && (ram_write_queue[IQUEUE_W-1:TILE_ADDR_W] == ROW_W'(row)));
          row_read[row]  <= (read_queue_next[reader][IQUEUE_W-1:TILE_ADDR_W] == ROW_W'(row));
        end
      end
    end

    for (genvar group = 0; group < PIN_GROUPS; group++) begin : g_address_copy
      (* keep *)
      always_ff @(posedge clk) begin
        pin_write_address[group] <= init_write ? init_address : ram_write_queue[TILE_ADDR_W-1:0];
        pin_read_address[group]  <= read_queue_next[reader][TILE_ADDR_W-1:0];
      end
    end

    for (genvar group = 0; group < DATA_GROUPS; group++) begin : g_data_copy
      (* keep *)
      always_ff @(posedge clk) pin_write_data[group] <= init_write ? '0 : padded(ram_write_data);
    end

    // Register the read queue for the pipeline
    always_ff @(posedge clk) begin
      queue_s0 <= read_queue_next[reader];
    end

    // Read only the addressed row
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int unsigned GROUP_INDEX = (row * COLUMNS + column) / PIN_GROUP;

        bvx_regfile_1r1w #(
          .DEPTH(TILE_DEPTH),
          .WIDTH(TILE_WIDTH)
        ) u_tile (
          .clk(clk),
          .rst_n(rst_n),
          .write(row_write[row]),
          .write_address(pin_write_address[GROUP_INDEX]),
          .write_data(pin_write_data[row/PIN_GROUP][column*TILE_WIDTH+:TILE_WIDTH]),
          .read(row_read[row]),
          .read_address(pin_read_address[GROUP_INDEX]),
          .read_data(row_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Track the read address down the pipeline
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

    assign row_s1   = queue_s1[IQUEUE_W-1:TILE_ADDR_W];
    assign ram_data = row_data[row_s1][WIDTH-1:0];

    // Forward the write of this cycle and the two before, which the tiles did not yet hold at the read
    always_comb begin
      if (ram_write && ram_write_queue == queue_s1) value_s1 = ram_write_data;
      else if (last_valid && last_queue == queue_s1) value_s1 = last_data;
      else if (older_valid && older_queue == queue_s1) value_s1 = older_data;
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

// One-port RAM on ASAP7 macros

module bvx_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 256,
  parameter bit PIN_FLOPS = 1'b0,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  // Only the pin flops are reset
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic              rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic              write,
  input  logic [ADDR_W-1:0] write_address,
  input  logic [WIDTH-1:0]  write_data,
  input  logic              read,
  input  logic [ADDR_W-1:0] read_address,
  output logic [WIDTH-1:0]  read_data
);

  // Macro shapes, in the order of the selector cases
  localparam int unsigned SHAPES = 9;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{128, 2048, 256, 256, 256, 64, 64, 64, 64};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 39, 256, 32, 34, 21, 25, 256, 28};

  // Footprints are in square microns and include the 2 um placement halo on each side, because
  // small macros lose more to the halo than their bit density suggests.
  localparam int unsigned SHAPE_AREA[SHAPES] = '{531, 4151, 3278, 569, 595, 145, 172, 1893, 187};

  function automatic int unsigned tile_count(int unsigned shape);
    return ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape]) *
           ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]);
  endfunction

  // Pick the shape with the smallest total footprint
  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      if (tile_count(shape) * SHAPE_AREA[shape] < tile_count(best) * SHAPE_AREA[best]) begin
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  localparam int unsigned MACROS = ROWS * COLUMNS;
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = (MACROS + GROUP - 1) / GROUP;
  localparam int unsigned ROW_GROUPS = (ROWS + GROUP - 1) / GROUP;

  logic [ADDR_W-1:0]       address;
  logic [MACRO_ADDR_W-1:0] macro_address;
  logic [ROW_W-1:0]        row;
  logic [ROW_W-1:0]        read_row;
  logic [PADDED_W-1:0]     padded_write;
  logic [PADDED_W-1:0]     row_data[ROWS];
  logic [ROWS-1:0]         row_enable;

  // Share the port, write first
  assign address = write ? write_address : read_address;
  assign padded_write = PADDED_W'(write_data);

  // Split the address into row and word
  if (ROWS > 1) begin : g_rows
    assign row = address[ADDR_W-1:MACRO_ADDR_W];
    assign macro_address = address[MACRO_ADDR_W-1:0];
  end else begin : g_one_row
    assign row = '0;
    assign macro_address = MACRO_ADDR_W'(address);
  end

  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_enable
    assign row_enable[row_index] = (write || read) && (row == ROW_W'(row_index));
  end

  if (PIN_FLOPS) begin : g_pin_flops
    localparam int unsigned ENABLE_COPIES = (COLUMNS + GROUP - 1) / GROUP;

    logic [ROWS-1:0][ENABLE_COPIES-1:0]  pin_enable;
    logic [GROUPS-1:0]                   pin_write;
    logic [GROUPS-1:0][MACRO_ADDR_W-1:0] pin_address;
    logic [ROW_GROUPS-1:0][PADDED_W-1:0] pin_data;
    logic                                pin_read;
    logic [ROW_W-1:0]                    pin_row;

    // Copy every pin flop so that none drives more than GROUP macros. Keep holds the
    // copies apart, because the flow does not buffer nets that end at macro pins.
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_enable_copy
      for (genvar copy = 0; copy < ENABLE_COPIES; copy++) begin : g_copy
        (* keep *)
        always_ff @(posedge clk) begin
          if (!rst_n) pin_enable[row_index][copy] <= 1'b0;
          else pin_enable[row_index][copy] <= row_enable[row_index];
        end
      end
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group_copy
      (* keep *)
      always_ff @(posedge clk) begin
        if (!rst_n) pin_write[group] <= 1'b0;
        else pin_write[group] <= write;
      end

      (* keep *)
      always_ff @(posedge clk) pin_address[group] <= macro_address;
    end

    for (genvar group = 0; group < ROW_GROUPS; group++) begin : g_data_copy
      (* keep *)
      always_ff @(posedge clk) pin_data[group] <= padded_write;
    end

    // Tile rows by depth and columns by width
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int unsigned GROUP_INDEX = (row_index * COLUMNS + column) / GROUP;

        bvx_ram_macro #(
            .SHAPE(SHAPE),
            .ADDR_W(MACRO_ADDR_W),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk(clk),
            .enable(pin_enable[row_index][column/GROUP]),
            .write(pin_write[GROUP_INDEX]),
            .address(pin_address[GROUP_INDEX]),
            .write_data(pin_data[row_index/GROUP][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .read_data(row_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Steer the read row a cycle after the request
    always_ff @(posedge clk) begin
      if (!rst_n) pin_read <= 1'b0;
      else pin_read <= read && !write;
    end

    always_ff @(posedge clk) begin
      pin_row <= row;
      if (pin_read) read_row <= pin_row;
    end

  end else begin : g_direct_pins
    // Tile rows by depth and columns by width
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        bvx_ram_macro #(
            .SHAPE(SHAPE),
            .ADDR_W(MACRO_ADDR_W),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk(clk),
            .enable(row_enable[row_index]),
            .write(write),
            .address(macro_address),
            .write_data(padded_write[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .read_data(row_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Steer the read row, which the macro outputs do not hold
    always_ff @(posedge clk) begin
      if (read && !write) read_row <= row;
    end
  end

  assign read_data = row_data[read_row][WIDTH-1:0];

endmodule

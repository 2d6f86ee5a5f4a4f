// One-read one-write table

module bvx_ram_1r1w #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned READ_LATENCY = 1,
  parameter bit PIN_FLOPS = 1'b0,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  // The flop method without pin flops keeps no state under reset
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

  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned REGFILE_DEPTH = 128;
  localparam int unsigned REGFILE_WIDTH = 64;

  logic [WIDTH-1:0] array_data;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0]  memory[DEPTH];
    logic              array_write;
    logic [ADDR_W-1:0] array_write_address;
    logic [WIDTH-1:0]  array_write_data;
    logic              array_read;
    logic [ADDR_W-1:0] array_read_address;

    // Delay the access as the macro tables do, to keep one latency per mode
    if (PIN_FLOPS) begin : g_delay
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          array_write <= 1'b0;
          array_read  <= 1'b0;
        end else begin
          array_write <= write;
          array_read  <= read;
        end
      end

      always_ff @(posedge clk) begin
        array_write_address <= write_address;
        array_write_data    <= write_data;
        array_read_address  <= read_address;
      end
    end else begin : g_now
      assign array_write         = write;
      assign array_write_address = write_address;
      assign array_write_data    = write_data;
      assign array_read          = read;
      assign array_read_address  = read_address;
    end

    // Store in flops, old data on a same-cycle write
    always_ff @(posedge clk) begin
      if (array_write) memory[array_write_address] <= array_write_data;
    end

    always_ff @(posedge clk) begin
      if (array_read) array_data <= memory[array_read_address];
    end

  end else if (DEPTH <= REGFILE_DEPTH) begin : g_regfile
    localparam int unsigned TILES = (WIDTH + REGFILE_WIDTH - 1) / REGFILE_WIDTH;
    localparam int unsigned PADDED_W = TILES * REGFILE_WIDTH;
    logic [PADDED_W-1:0] padded_write;
    logic [PADDED_W-1:0] padded_read;

    // Tile the width over register-file macros
    if (PADDED_W > WIDTH) begin : g_pad
      assign padded_write = {{(PADDED_W - WIDTH) {1'b0}}, write_data};
    end else begin : g_exact
      assign padded_write = write_data;
    end

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      bvx_regfile_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(REGFILE_WIDTH),
          .PIN_FLOPS(PIN_FLOPS)
      ) u_regfile (
          .clk(clk),
          .rst_n(rst_n),
          .write(write),
          .write_address(write_address),
          .write_data(padded_write[tile*REGFILE_WIDTH+:REGFILE_WIDTH]),
          .read(read),
          .read_address(read_address),
          .read_data(padded_read[tile*REGFILE_WIDTH+:REGFILE_WIDTH])
      );
    end

    assign array_data = padded_read[WIDTH-1:0];

  end else begin : g_two_bank
    // Round the live word to a power of two so that an entry number splits into word and bit
    localparam int unsigned LIVE_WORD = (DEPTH > 1024) ? 2 ** $clog2(DEPTH / 1024) : 1;
    localparam int unsigned LIVE_WORDS = (DEPTH + LIVE_WORD - 1) / LIVE_WORD;
    localparam int unsigned WORD_W = (LIVE_WORDS > 1) ? $clog2(LIVE_WORDS) : 1;
    localparam int unsigned BIT_W = (LIVE_WORD > 1) ? $clog2(LIVE_WORD) : 1;

    logic [LIVE_WORD-1:0]  live[LIVE_WORDS];
    logic [LIVE_WORDS-1:0] word_valid;
    logic [WORD_W-1:0]     read_word;
    logic [WORD_W-1:0]     write_word;
    logic [BIT_W-1:0]      read_bit;
    logic [BIT_W-1:0]      write_bit;
    logic [LIVE_WORD-1:0]  read_live;
    logic [LIVE_WORD-1:0]  write_live;
    logic                  read_bank;
    logic                  write_bank;
    logic                  data_bank;
    logic [WIDTH-1:0]      bank_data[2];

    // Split entry numbers into live word and bit
    if (LIVE_WORD > 1) begin : g_words
      assign read_word  = read_address[ADDR_W-1:BIT_W];
      assign write_word = write_address[ADDR_W-1:BIT_W];
      assign read_bit   = read_address[BIT_W-1:0];
      assign write_bit  = write_address[BIT_W-1:0];
    end else begin : g_bits
      assign read_word  = read_address;
      assign write_word = write_address;
      assign read_bit   = '0;
      assign write_bit  = '0;
    end

    // Treat a live word as zero until its first write after reset
    assign read_live  = word_valid[read_word] ? live[read_word] : '0;
    assign write_live = word_valid[write_word] ? live[write_word] : '0;

    // Read the live bank, write the other one when that bank is busy
    assign read_bank  = read_live[read_bit];
    assign write_bank = read ? !read_bank : write_live[write_bit];

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      bvx_ram_1p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .PIN_FLOPS(PIN_FLOPS)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .write(write && (write_bank == 1'(bank))),
          .write_address(write_address),
          .write_data(write_data),
          .read(read && (read_bank == 1'(bank))),
          .read_address(read_address),
          .read_data(bank_data[bank])
      );
    end

    // Track the bank that holds each entry
    always_ff @(posedge clk) begin
      if (!rst_n) word_valid <= '0;
      else if (write) word_valid[write_word] <= 1'b1;
    end

    always_ff @(posedge clk) begin
      if (write) begin
        live[write_word] <= write_live;
        live[write_word][write_bit] <= write_bank;
      end
    end

    // Steer the read data by the bank chosen at the request
    if (PIN_FLOPS) begin : g_bank_delay
      logic pin_read;
      logic pin_bank;

      always_ff @(posedge clk) begin
        if (!rst_n) pin_read <= 1'b0;
        else pin_read <= read;
      end

      always_ff @(posedge clk) begin
        if (read) pin_bank <= read_bank;
        if (pin_read) data_bank <= pin_bank;
      end
    end else begin : g_bank_now
      always_ff @(posedge clk) begin
        if (read) data_bank <= read_bank;
      end
    end

    assign array_data = bank_data[data_bank];
  end

  // Output register for the two-cycle variant
  if (READ_LATENCY == 2) begin : g_output_register
    localparam int unsigned DELAY = 1 + int'(PIN_FLOPS);

    logic [DELAY-1:0] read_delayed;

    always_ff @(posedge clk) begin
      if (!rst_n) read_delayed <= '0;
      else read_delayed <= DELAY'({read_delayed, read});
    end

    always_ff @(posedge clk) begin
      if (read_delayed[DELAY-1]) read_data <= array_data;
    end
  end else begin : g_direct
    assign read_data = array_data;
  end

endmodule

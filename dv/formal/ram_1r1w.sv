// Two-bank table proof harness

module bvx_formal_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 17,
  parameter int unsigned READ_LATENCY = 1,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              clk,
  input logic              rst_n,
  input logic              write,
  input logic [ADDR_W-1:0] write_address,
  input logic [WIDTH-1:0]  write_data,
  input logic              read,
  input logic [ADDR_W-1:0] read_address,
  input logic [ADDR_W-1:0] watch
);

  logic [WIDTH-1:0]        read_data;
  logic                    started = 1'b0;
  logic [ADDR_W-1:0]       watch_last;
  logic                    watched;
  logic [WIDTH-1:0]        watched_data;
  logic [READ_LATENCY:0]   check_valid;
  logic [WIDTH-1:0]        check_data [READ_LATENCY+1];

  bvx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .write_address(write_address),
      .write_data(write_data),
      .read(read),
      .read_address(read_address),
      .read_data(read_data)
  );

  // Start in reset and watch one entry chosen by the solver
  always_ff @(posedge clk) begin
    started    <= 1'b1;
    watch_last <= watch;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (watch == watch_last);
  end

  // Keep the last value written to the watched entry
  always_ff @(posedge clk) begin
    if (!rst_n) watched <= 1'b0;
    else if (write && (write_address == watch)) watched <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (write && (write_address == watch)) watched_data <= write_data;
  end

  // Carry each read of the watched entry to its return cycle
  assign check_valid[0] = read && (read_address == watch) && watched;
  assign check_data[0]  = watched_data;

  for (genvar stage = 1; stage <= READ_LATENCY; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (!rst_n) check_valid[stage] <= 1'b0;
      else check_valid[stage] <= check_valid[stage-1];
      check_data[stage] <= check_data[stage-1];
    end
  end

  // A read returns the last value written before it
  always_comb begin
    if (rst_n && check_valid[READ_LATENCY]) assert (read_data == check_data[READ_LATENCY]);
  end

  // Tie the watched entry of the storage to the last write, so that induction holds
  if (DEPTH * WIDTH <= 4096) begin : g_flops
    always_comb begin
      if (started && watched) assert (u_ram.g_flops.memory[watch] == watched_data);
    end
  end else if (DEPTH <= 128) begin : g_regfile
    localparam int unsigned TILES = (WIDTH + 63) / 64;
    logic [TILES*64-1:0] padded;
    assign padded = (TILES * 64)'(watched_data);
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      always_comb begin
        if (started && watched) assert (u_ram.g_regfile.g_tile[tile].u_regfile.memory[watch] == padded[tile*64+:64]);
      end
    end
  end else begin : g_two_bank
    localparam int unsigned LIVE_WORD = (DEPTH > 1024) ? 2 ** $clog2(DEPTH / 1024) : 1;
    localparam int unsigned BIT_W = (LIVE_WORD > 1) ? $clog2(LIVE_WORD) : 1;
    logic [ADDR_W-1:0] word;
    logic [BIT_W-1:0]  offset;
    logic              bank;

    if (LIVE_WORD > 1) begin : g_words
      assign word   = ADDR_W'(watch >> BIT_W);
      assign offset = watch[BIT_W-1:0];
    end else begin : g_bits
      assign word   = watch;
      assign offset = '0;
    end

    assign bank = u_ram.g_two_bank.live[word][offset];

    always_comb begin
      if (started && watched) begin
        assert (u_ram.g_two_bank.word_valid[word]);
        if (bank) assert (u_ram.g_two_bank.g_bank[1].u_bank.memory[watch] == watched_data);
        else assert (u_ram.g_two_bank.g_bank[0].u_bank.memory[watch] == watched_data);
      end
    end

    // Reach a read of the watched entry from the second bank, with a write beside it
    always_comb begin
      if (rst_n) cover (check_valid[0] && bank && write && (write_address != watch));
    end
  end

endmodule

// Ingress free slot list

module bvx_ibm_freelist
  import bvx_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  logic               init_valid,
  input  logic [ISLOT_W-2:0] init_index,
  input  logic               release_valid,
  input  logic [ISLOT_W-1:0] release_slot,
  input  logic               discard_valid,
  input  logic [ISLOT_W-1:0] discard_slot,
  output logic               free_valid,
  output logic [ISLOT_W-1:0] free_slot,
  input  logic               free_pop,
  output logic [  ISLOT_W:0] free_count
);

  localparam int unsigned BANK_DEPTH = ING_SLOTS / 2;
  localparam int unsigned INDEX_W = ISLOT_W - 1;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  logic [           ISLOT_W:0]              write_pointer;
  logic [           ISLOT_W:0]              read_pointer;
  logic [           ISLOT_W:0]              stored;
  logic [                 1:0]              push_count;
  logic [                 1:0]              bank_write;
  logic [                 1:0][INDEX_W-1:0] bank_index;
  logic [                 1:0][ISLOT_W-1:0] bank_data;
  logic [                 1:0][ISLOT_W-1:0] bank_read_data;
  logic                                     fetch;
  logic                                     fetch_bank;
  logic                                     fetched;
  logic                                     fetched_bank;
  logic                                     prefetch_ready;
  logic [PREFETCH_COUNT_W-1:0]              prefetch_count;
  logic [         ISLOT_W-1:0]              first_slot;
  logic [         ISLOT_W-1:0]              second_slot;
  logic                                     first_valid;
  logic                                     second_valid;

  // Gather up to two pushes per cycle
  always_comb begin
    first_valid  = 1'b0;
    second_valid = 1'b0;
    first_slot   = release_slot;
    second_slot  = discard_slot;
    if (init_valid) begin
      first_valid  = 1'b1;
      second_valid = 1'b1;
      first_slot   = {init_index, 1'b0};
      second_slot  = {init_index, 1'b1};
    end else if (release_valid) begin
      first_valid  = 1'b1;
      second_valid = discard_valid;
    end else if (discard_valid) begin
      first_valid = 1'b1;
      first_slot  = discard_slot;
    end
    push_count = 2'(first_valid) + 2'(second_valid);
  end

  // Steer pushes to the banks by entry parity
  always_comb begin
    bank_write = '0;
    bank_index = '0;
    bank_data  = '0;
    if (first_valid) begin
      bank_write[write_pointer[0]] = 1'b1;
      bank_index[write_pointer[0]] = write_pointer[ISLOT_W-1:1];
      bank_data[write_pointer[0]]  = first_slot;
    end
    if (second_valid) begin
      bank_write[!write_pointer[0]] = 1'b1;
      bank_index[!write_pointer[0]] = write_pointer[ISLOT_W-1:1] + INDEX_W'(write_pointer[0]);
      bank_data[!write_pointer[0]]  = second_slot;
    end
  end

  // Two banks take two pushes in a cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    bvx_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ISLOT_W),
        .READ_LATENCY(1)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .write(bank_write[bank]),
        .write_address(bank_index[bank]),
        .write_data(bank_data[bank]),
        .read(fetch && (fetch_bank == 1'(bank))),
        .read_address(read_pointer[ISLOT_W-1:1]),
        .read_data(bank_read_data[bank])
    );
  end

  // Fetch an entry written in an earlier cycle while the prefetch has room
  assign stored     = write_pointer - read_pointer;
  assign fetch_bank = read_pointer[0];
  assign fetch      = (stored != '0) && ({1'b0, prefetch_count} + 4'(fetched) < 4'(PREFETCH_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      fetched       <= 1'b0;
      fetched_bank  <= 1'b0;
    end else begin
      write_pointer <= write_pointer + (ISLOT_W + 1)'(push_count);
      if (fetch) read_pointer <= read_pointer + 1'b1;
      fetched      <= fetch;
      fetched_bank <= fetch_bank;
    end
  end

  // Head entries in flops
  bvx_fifo #(
      .DEPTH(PREFETCH_DEPTH),
      .WIDTH(ISLOT_W)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fetched),
      .in_ready(prefetch_ready),
      .in_data(bank_read_data[fetched_bank]),
      .out_valid(free_valid),
      .out_ready(free_pop),
      .out_data(free_slot),
      .count(prefetch_count)
  );

  assign free_count = stored + (ISLOT_W + 1)'(prefetch_count) + (ISLOT_W + 1)'(fetched);

endmodule

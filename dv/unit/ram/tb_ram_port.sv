// Random traffic on one table

module tb_ram_port #(
  parameter int unsigned DEPTH = 4104,
  parameter int unsigned WIDTH = 15,
  parameter int unsigned READ_LATENCY = 1,
  parameter bit PIN_FLOPS = 1'b0,
  parameter int unsigned CYCLES = 20000
) (
  input  logic clk,
  input  logic rst_n,
  input  logic start,
  output logic done,
  output int   reads,
  output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LATENCY = READ_LATENCY + int'(PIN_FLOPS);

  logic              write;
  logic [ADDR_W-1:0] write_address;
  logic [WIDTH-1:0]  write_data;
  logic              read;
  logic [ADDR_W-1:0] read_address;
  logic [WIDTH-1:0]  read_data;
  logic [WIDTH-1:0]  model[DEPTH];
  logic [LATENCY-1:0] expect_valid;
  logic [WIDTH-1:0]  expect_data[LATENCY];

  bvx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .READ_LATENCY(READ_LATENCY),
      .PIN_FLOPS(PIN_FLOPS)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .write_address(write_address),
      .write_data(write_data),
      .read(read),
      .read_address(read_address),
      .read_data(read_data)
  );

  // Pick an address, mostly from a small set so that reads meet recent writes
  function automatic logic [ADDR_W-1:0] pick_address();
    if ($urandom_range(4) == 0) return ADDR_W'($urandom_range(DEPTH - 1));
    return ADDR_W'($urandom_range(15));
  endfunction

  // Fill every entry, then read and write at random. A read returns the data before any
  // write of its own cycle, LATENCY cycles later.
  initial begin
    write = 1'b0;
    read = 1'b0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    expect_valid = '0;
    done = 1'b0;
    reads = 0;
    errors = 0;
    wait (start);
    for (int entry = 0; entry < int'(DEPTH); entry++) begin
      @(negedge clk);
      write = 1'b1;
      write_address = ADDR_W'(entry);
      write_data = WIDTH'({$urandom, $urandom, $urandom, $urandom});
      model[entry] = write_data;
    end
    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      @(negedge clk);
      if (expect_valid[LATENCY-1]) begin
        reads++;
        if (read_data !== expect_data[LATENCY-1]) begin
          errors++;
          if (errors <= 5) begin
            $display("[tb_ram] %0dx%0d latency %0d pin flops %0d: read %h, expected %h", DEPTH,
                     WIDTH, READ_LATENCY, PIN_FLOPS, read_data, expect_data[LATENCY-1]);
          end
        end
      end
      for (int stage = LATENCY - 1; stage > 0; stage--) begin
        expect_valid[stage] = expect_valid[stage-1];
        expect_data[stage]  = expect_data[stage-1];
      end
      write = ($urandom_range(2) != 0);
      read = ($urandom_range(2) != 0);
      write_address = pick_address();
      read_address = ($urandom_range(1) == 0) ? write_address : pick_address();
      write_data = WIDTH'({$urandom, $urandom, $urandom, $urandom});
      expect_valid[0] = read;
      expect_data[0] = model[read_address];
      if (write) model[write_address] = write_data;
    end
    @(negedge clk);
    write = 1'b0;
    read = 1'b0;
    done = 1'b1;
  end

endmodule

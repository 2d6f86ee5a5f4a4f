// RAM wrapper testbench

module tb_ram;

  localparam int unsigned PORTS = 8;

  logic clk;
  logic rst_n;
  logic start;
  logic [PORTS-1:0] done;
  int reads[PORTS];
  int errors[PORTS];

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Two-bank, register-file and flop tables, each without and with pin flops
  localparam int unsigned DEPTHS[PORTS] = '{4104, 4104, 16384, 128, 128, 64, 64, 2048};
  localparam int unsigned WIDTHS[PORTS] = '{15, 15, 102, 100, 100, 30, 30, 64};
  localparam int unsigned LATENCIES[PORTS] = '{1, 1, 2, 1, 1, 2, 2, 2};
  localparam bit PINS[PORTS] = '{1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1};

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    tb_ram_port #(
        .DEPTH(DEPTHS[port]),
        .WIDTH(WIDTHS[port]),
        .READ_LATENCY(LATENCIES[port]),
        .PIN_FLOPS(PINS[port])
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .start(start),
        .done(done[port]),
        .reads(reads[port]),
        .errors(errors[port])
    );
  end

  // Reset, run every table at once, then count a table as passed with reads and no error
  initial begin
    int passed;
    int failed;
    rst_n = 1'b0;
    start = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    start = 1'b1;
    $display("[tb_ram] %0d tables under random reads and writes", PORTS);
    wait (&done);
    passed = 0;
    failed = 0;
    for (int port = 0; port < PORTS; port++) begin
      $display("[tb_ram] table %0d: %0d reads, %0d errors", port, reads[port], errors[port]);
      if ((errors[port] == 0) && (reads[port] > 1000)) passed++;
      else failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

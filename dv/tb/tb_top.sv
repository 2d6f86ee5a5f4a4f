// Top-level testbench

`timescale 1ps / 1ps

module tb_top;

  localparam int HostBits = bvx_pkg::HOST_W;
  localparam int HostBytes = bvx_pkg::HOST_BYTES;
  localparam int LaneBits = bvx_pkg::LANE_W;
  localparam int RxUserBits = bvx_pkg::HRX_USER_W;
  localparam int TxUserBits = bvx_pkg::HTX_USER_W;
  localparam int PauseBits = bvx_pkg::PAUSE_W;
  localparam int Links = bvx_pkg::NUM_LINKS;
  localparam int LinkBits = bvx_pkg::LINK_W;
  localparam int ApbAddrBits = bvx_pkg::APB_ADDR_W;
  localparam int ApbDataBits = bvx_pkg::APB_DATA_W;
  localparam int HalfPeriod = 938;

  import "DPI-C" function void bvx_tb_sizes(
    input int links,
    input int planes,
    input int adapters,
    input int ports,
    input int groups,
    input int ingress_slots,
    input int egress_slots,
    input int window,
    input int init_cycles,
    input int adapter_bits,
    input int port_bits,
    input int group_bits
  );

  import "DPI-C" function void bvx_tb_steady(input int on);

  import "DPI-C" function int bvx_tb_init(
    input string name,
    input int    seed,
    input int    model_device,
    input string cases,
    input int    trace
  );

  import "DPI-C" function void bvx_tb_cycle(
    input  bit                         hrx_tready,
    input  bit                         htx_tvalid,
    input  bit [HostBits-1:0]          htx_tdata,
    input  bit [HostBytes-1:0]         htx_tkeep,
    input  bit                         htx_tlast,
    input  bit [LaneBits-1:0]          htx_tdest,
    input  bit [TxUserBits-1:0]        htx_tuser,
    input  bit [PauseBits-1:0]         pause_out,
    input  bit [Links*LinkBits-1:0]    link_tx_data,
    input  bit [Links-1:0]             link_tx_valid,
    input  bit                         irq,
    output bit                         rst_n,
    output bit                         hrx_tvalid,
    output bit [HostBits-1:0]          hrx_tdata,
    output bit [HostBytes-1:0]         hrx_tkeep,
    output bit                         hrx_tlast,
    output bit [LaneBits-1:0]          hrx_tid,
    output bit [RxUserBits-1:0]        hrx_tuser,
    output bit                         htx_tready,
    output bit [PauseBits-1:0]         pause_in,
    output bit [Links-1:0]             link_tx_ready,
    output bit [Links*LinkBits-1:0]    link_rx_data,
    output bit [Links-1:0]             link_rx_valid,
    output bit [Links-1:0]             link_block_lock,
    output bit [31:0]                  flags
  );

  import "DPI-C" function int bvx_apb_poll(
    output bit [ApbAddrBits-1:0] addr,
    output bit [ApbDataBits-1:0] data,
    output bit                   write
  );

  import "DPI-C" function void bvx_apb_complete(
    input bit [ApbDataBits-1:0] rdata,
    input bit                   slverr
  );

  import "DPI-C" function longint bvx_tb_limit();

  import "DPI-C" function void bvx_tb_timeout();

  // Device ports
  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            hrx_tvalid = 1'b0;
  logic                            hrx_tready;
  logic [HostBits-1:0]             hrx_tdata = '0;
  logic [HostBytes-1:0]            hrx_tkeep = '0;
  logic                            hrx_tlast = 1'b0;
  logic [LaneBits-1:0]             hrx_tid = '0;
  logic [RxUserBits-1:0]           hrx_tuser = '0;
  logic                            htx_tvalid;
  logic                            htx_tready = 1'b0;
  logic [HostBits-1:0]             htx_tdata;
  logic [HostBytes-1:0]            htx_tkeep;
  logic                            htx_tlast;
  logic [LaneBits-1:0]             htx_tdest;
  logic [TxUserBits-1:0]           htx_tuser;
  logic [PauseBits-1:0]            pause_out;
  logic [PauseBits-1:0]            pause_in = '0;
  logic [Links-1:0][LinkBits-1:0]  link_tx_data;
  logic [Links-1:0]                link_tx_valid;
  logic [Links-1:0]                link_tx_ready = '0;
  logic [Links-1:0][LinkBits-1:0]  link_rx_data = '0;
  logic [Links-1:0]                link_rx_valid = '0;
  logic [Links-1:0]                link_block_lock = '0;
  logic [ApbAddrBits-1:0]          paddr = '0;
  logic                            psel = 1'b0;
  logic                            penable = 1'b0;
  logic                            pwrite = 1'b0;
  logic [ApbDataBits-1:0]          pwdata = '0;
  logic [ApbDataBits/8-1:0]        pstrb = '0;
  logic [ApbDataBits-1:0]          prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;

  // Scoreboard verdicts for the port checker
  logic [31:0]                     flags = '0;
  longint                          cycle = 0;
  longint                          limit = 0;

  bvx_top dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .hrx_tvalid     (hrx_tvalid),
    .hrx_tready     (hrx_tready),
    .hrx_tdata      (hrx_tdata),
    .hrx_tkeep      (hrx_tkeep),
    .hrx_tlast      (hrx_tlast),
    .hrx_tid        (hrx_tid),
    .hrx_tuser      (hrx_tuser),
    .htx_tvalid     (htx_tvalid),
    .htx_tready     (htx_tready),
    .htx_tdata      (htx_tdata),
    .htx_tkeep      (htx_tkeep),
    .htx_tlast      (htx_tlast),
    .htx_tdest      (htx_tdest),
    .htx_tuser      (htx_tuser),
    .pause_out      (pause_out),
    .pause_in       (pause_in),
    .link_tx_data   (link_tx_data),
    .link_tx_valid  (link_tx_valid),
    .link_tx_ready  (link_tx_ready),
    .link_rx_data   (link_rx_data),
    .link_rx_valid  (link_rx_valid),
    .link_block_lock(link_block_lock),
    .paddr          (paddr),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq)
  );

  tb_port_checker #(
    .HostBits  (HostBits),
    .HostBytes (HostBytes),
    .LaneBits  (LaneBits),
    .TxUserBits(TxUserBits),
    .Links     (Links),
    .LinkBits  (LinkBits),
    .AddrBits  (ApbAddrBits),
    .DataBits  (ApbDataBits),
    .InitCycles(bvx_pkg::INIT_CYCLES)
  ) port_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .htx_tvalid   (htx_tvalid),
    .htx_tready   (htx_tready),
    .htx_tdata    (htx_tdata),
    .htx_tkeep    (htx_tkeep),
    .htx_tlast    (htx_tlast),
    .htx_tdest    (htx_tdest),
    .htx_tuser    (htx_tuser),
    .link_tx_data (link_tx_data),
    .link_tx_valid(link_tx_valid),
    .link_tx_ready(link_tx_ready),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pready       (pready),
    .prdata       (prdata),
    .pslverr      (pslverr),
    .flags        (flags)
  );

  always #HalfPeriod clk = ~clk;

  // Select the test
  initial begin
    string name;
    int seed;
    int model_device;
    string cases;
    int trace;
    if (!$value$plusargs("test=%s", name)) name = "uc_cell256_one_class";
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases";
    if (!$value$plusargs("trace=%d", trace)) trace = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    model_device = $test$plusargs("model_device") ? 1 : 0;

    // Hand the model the sizes of the configuration that was built
    bvx_tb_sizes(bvx_pkg::NUM_LINKS, bvx_pkg::NUM_PLANES, bvx_pkg::NUM_ADAPTERS, bvx_pkg::NUM_FPORTS,
                 bvx_pkg::NUM_MC_GROUPS, bvx_pkg::ING_SLOTS, bvx_pkg::EGR_SLOTS, bvx_pkg::REORDER_WINDOW,
                 bvx_pkg::INIT_CYCLES, bvx_pkg::ADAPTER_W, bvx_pkg::FPORT_W, bvx_pkg::MCGROUP_W);
    bvx_tb_steady($test$plusargs("steady") ? 1 : 0);
    if (bvx_tb_init(name, seed, model_device, cases, trace) == 0) $fatal(1, "test %s cannot start", name);
    limit = bvx_tb_limit();
  end

  // Exchange all ports with the models once per cycle
  always @(posedge clk) begin
    bit                      next_rst_n;
    bit                      next_hrx_tvalid;
    bit [HostBits-1:0]       next_hrx_tdata;
    bit [HostBytes-1:0]      next_hrx_tkeep;
    bit                      next_hrx_tlast;
    bit [LaneBits-1:0]       next_hrx_tid;
    bit [RxUserBits-1:0]     next_hrx_tuser;
    bit                      next_htx_tready;
    bit [PauseBits-1:0]      next_pause_in;
    bit [Links-1:0]          next_link_tx_ready;
    bit [Links*LinkBits-1:0] next_link_rx_data;
    bit [Links-1:0]          next_link_rx_valid;
    bit [Links-1:0]          next_link_block_lock;
    bit [31:0]               next_flags;

    bvx_tb_cycle(hrx_tready, htx_tvalid, htx_tdata, htx_tkeep, htx_tlast, htx_tdest, htx_tuser, pause_out,
                 link_tx_data, link_tx_valid, irq, next_rst_n, next_hrx_tvalid, next_hrx_tdata, next_hrx_tkeep,
                 next_hrx_tlast, next_hrx_tid, next_hrx_tuser, next_htx_tready, next_pause_in, next_link_tx_ready,
                 next_link_rx_data, next_link_rx_valid, next_link_block_lock, next_flags);

    rst_n           <= next_rst_n;
    hrx_tvalid      <= next_hrx_tvalid;
    hrx_tdata       <= next_hrx_tdata;
    hrx_tkeep       <= next_hrx_tkeep;
    hrx_tlast       <= next_hrx_tlast;
    hrx_tid         <= next_hrx_tid;
    hrx_tuser       <= next_hrx_tuser;
    htx_tready      <= next_htx_tready;
    pause_in        <= next_pause_in;
    link_tx_ready   <= next_link_tx_ready;
    link_rx_data    <= next_link_rx_data;
    link_rx_valid   <= next_link_rx_valid;
    link_block_lock <= next_link_block_lock;
    flags           <= next_flags;
    cycle           <= cycle + 1;

    // Stop at the end of the test or at the watchdog
    if (next_flags[0]) begin
      if (next_flags[1]) $finish;
      else $fatal(1, "test failed");
    end
    if (limit != 0 && cycle > limit) begin
      bvx_tb_timeout();
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // Run one APB access; the access phase completes at the second rising edge
  task automatic apb_access(input bit [ApbAddrBits-1:0] addr, input bit [ApbDataBits-1:0] data, input bit write,
                            output bit [ApbDataBits-1:0] rdata, output bit error);
    paddr   = addr;
    pwdata  = data;
    pwrite  = write;
    pstrb   = '1;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    error = pslverr;
  endtask

  // Drive the register port from the access queue
  initial begin
    bit [ApbAddrBits-1:0] addr;
    bit [ApbDataBits-1:0] data;
    bit [ApbDataBits-1:0] rdata;
    bit                   write;
    bit                   error;
    forever begin
      @(negedge clk);
      if (bvx_apb_poll(addr, data, write) != 0) begin
        apb_access(addr, data, write, rdata, error);
        bvx_apb_complete(rdata, error);
      end else begin
        psel    = 1'b0;
        penable = 1'b0;
      end
    end
  end

endmodule

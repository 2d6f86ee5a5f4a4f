// Register block testbench

module tb_reg;
  import bvx_pkg::*;

  logic                        clk = 1'b0;
  logic                        rst_n;
  logic [APB_ADDR_W-1:0]       paddr;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [APB_DATA_W-1:0]       pwdata;
  logic [APB_DATA_W/8-1:0]     pstrb;
  logic [APB_DATA_W-1:0]       prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;
  config_t                     cfg;
  hrx_events_t                 hrx_events;
  hlt_events_t                 hlt_events;
  rst_events_t                 rst_events;
  lnk_events_t [NUM_LINKS-1:0] lnk_events;
  host_tap_t                   hrx_tap;
  logic [NUM_MC_GROUPS-1:0]    mc_group_valid;
  host_tap_t                   htx_tap;
  logic [ECOUNT_W-1:0]         egress_slots;
  logic [NUM_LANES-1:0]        egress_lanes_busy;
  eps_events_t                 eps_events;
  mcp_status_t                 mcp_status;
  logic [ICOUNT_W-1:0]         ingress_slots;
  longint unsigned             expected_packets[2][NUM_EQUEUES];
  longint unsigned             expected_bytes[2][NUM_EQUEUES];
  int                          passed = 0;
  int                          failed = 0;
  longint                      cycle = 0;

  bvx_table_if #(
      .ADDR_W(FPORT_W),
      .DATA_W($bits(port_map_t))
  ) port_map (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_table_if #(
      .ADDR_W(MCGROUP_W),
      .DATA_W(NUM_ADAPTERS)
  ) mc_adapter_table (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_table_if #(
      .ADDR_W(MCGROUP_W),
      .DATA_W(NUM_LANES)
  ) mc_lane_table (
      .clk(clk),
      .rst_n(rst_n)
  );

  bvx_table_if #(
      .ADDR_W(SOURCE_STAT_W),
      .DATA_W(STAT_W)
  ) source_stats (
      .clk(clk),
      .rst_n(rst_n)
  );

  // Answer per-source counter reads one cycle later with a value made from the entry
  function automatic logic [STAT_W-1:0] source_value(int entry);
    return {32'hA500_0000 | 32'(entry), 32'(entry) * 32'h0001_0003};
  endfunction

  always @(posedge clk) begin
    if (source_stats.read) source_stats.data <= source_value(int'(source_stats.address));
  end

  bvx_reg dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg),
      .ibm_init_done(1'b1),
      .eoq_init_done(1'b1),
      .port_map(port_map),
      .mc_adapter_table(mc_adapter_table),
      .mc_lane_table(mc_lane_table),
      .source_stats(source_stats),
      .mc_group_valid(mc_group_valid),
      .hrx_events(hrx_events),
      .ibm_events('0),
      .vca_events('0),
      .dsp_events('0),
      .lnk_events(lnk_events),
      .merge_dropped(1'b0),
      .hlt_events(hlt_events),
      .rst_events(rst_events),
      .restart_peer_state('0),
      .ero_events('0),
      .eoq_events('0),
      .ecs_events('0),
      .hrx_tap(hrx_tap),
      .htx_tap(htx_tap),
      .egress_slots(egress_slots),
      .egress_lanes_busy(egress_lanes_busy),
      .ingress_slots(ingress_slots),
      .eps_events(eps_events),
      .mcp_events('0),
      .mcp_status(mcp_status)
  );

  always #1 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $display("FAIL: watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  task automatic check(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s expected 0x%08x seen 0x%08x", what, expected, seen);
    end
  endtask

  // Open packets on the host taps, per direction and lane
  int host_remaining[2][NUM_LANES];
  int host_class[2][NUM_LANES];
  int host_first[2][NUM_LANES];

  // Take the next beat of the open packet of a lane and count it here
  function automatic host_tap_t host_beat(int direction, int lane, int class_offset);
    host_tap_t tap;
    int        bytes;
    bytes = (host_remaining[direction][lane] > HOST_BYTES) ? HOST_BYTES : host_remaining[direction][lane];
    tap = '0;
    tap.beat = 1'b1;
    tap.lane = LANE_W'(lane);
    // Vary the class after the first beat, where it must be ignored
    tap.tclass = CLASS_W'(host_class[direction][lane] + (host_first[direction][lane] ? 0 : class_offset));
    host_remaining[direction][lane] -= bytes;
    host_first[direction][lane] = (host_remaining[direction][lane] == 0);
    tap.keep = (bytes == HOST_BYTES) ? '1 : ((HOST_BYTES)'(1) << bytes) - 1'b1;
    tap.last = (host_remaining[direction][lane] == 0);
    expected_bytes[direction][lane*NUM_CLASSES+host_class[direction][lane]] += longint'(bytes);
    if (tap.last) expected_packets[direction][lane*NUM_CLASSES+host_class[direction][lane]]++;
    return tap;
  endfunction

  // Drive random beats on both host taps, then finish every open packet
  task automatic host_traffic(int cycles, int seed);
    int unsigned random_state;
    random_state = seed;
    foreach (host_remaining[direction, lane]) host_remaining[direction][lane] = 0;
    for (int cycle_index = 0; cycle_index < cycles; cycle_index++) begin
      host_tap_t tap[2];
      for (int direction = 0; direction < 2; direction++) begin
        int lane;
        random_state = random_state * 1103515245 + 12345;
        lane = (random_state >> 8) % NUM_LANES;
        tap[direction] = '0;
        if (((random_state >> 16) % 8) != 0) begin
          if (host_remaining[direction][lane] == 0) begin
            host_first[direction][lane] = 1;
            host_remaining[direction][lane] = 64 + ((random_state >> 4) % 1500);
            host_class[direction][lane] = (random_state >> 20) % NUM_CLASSES;
          end
          tap[direction] = host_beat(direction, lane, (random_state >> 24) % 2);
        end
      end
      @(posedge clk);
      hrx_tap <= tap[0];
      htx_tap <= tap[1];
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      while (host_remaining[0][lane] > 0 || host_remaining[1][lane] > 0) begin
        host_tap_t tap[2];
        for (int direction = 0; direction < 2; direction++) begin
          tap[direction] = (host_remaining[direction][lane] > 0) ? host_beat(direction, lane, 1) : '0;
        end
        @(posedge clk);
        hrx_tap <= tap[0];
        htx_tap <= tap[1];
      end
    end
    @(posedge clk);
    hrx_tap <= '0;
    htx_tap <= '0;
    repeat (80) @(posedge clk);
  endtask

  // Preset one entry near the 32-bit boundary in both copies, then count over it
  task automatic stats_carry();
    logic [31:0] low;
    logic [31:0] high;
    logic        error;
    longint unsigned preset_bytes;
    longint unsigned preset_packets;
    preset_bytes   = 64'h0000_0002_ffff_ff00;
    preset_packets = 64'h0000_0005_ffff_fffe;
    dut.u_receive_stats.u_totals.g_regfile.g_tile[0].u_regfile.memory[13] = preset_bytes;
    dut.u_receive_stats.u_totals.g_regfile.g_tile[1].u_regfile.memory[13] = preset_packets;
    dut.u_receive_stats.u_readback.g_regfile.g_tile[0].u_regfile.memory[13] = preset_bytes;
    dut.u_receive_stats.u_readback.g_regfile.g_tile[1].u_regfile.memory[13] = preset_packets;
    // Leave the preset entry out of the table checkers, because it bypassed the write port
    dut.u_receive_stats.u_totals.u_ram_1r1w_checker.written[13] = 1'b0;
    dut.u_receive_stats.u_readback.u_ram_1r1w_checker.written[13] = 1'b0;
    for (int packet = 0; packet < 4; packet++) begin
      for (int beat_index = 0; beat_index < 2; beat_index++) begin
        @(posedge clk);
        hrx_tap.beat   <= 1'b1;
        hrx_tap.lane   <= LANE_W'(1);
        hrx_tap.tclass <= CLASS_W'(5);
        hrx_tap.keep   <= '1;
        hrx_tap.last   <= (beat_index == 1);
      end
    end
    @(posedge clk);
    hrx_tap <= '0;
    repeat (80) @(posedge clk);
    apb_read(16'h3000 + 16'(13 * 16), low, error);
    apb_read(16'h3000 + 16'(13 * 16) + 16'h4, high, error);
    if ({high, low} != preset_packets + 4) $display("  packets seen 0x%08x%08x", high, low);
    check("packets across the carry", {high, low} == preset_packets + 4 ? 32'd1 : 32'd0, 32'd1);
    apb_read(16'h3000 + 16'(13 * 16) + 16'h8, low, error);
    apb_read(16'h3000 + 16'(13 * 16) + 16'hC, high, error);
    if ({high, low} != preset_bytes + 1024) $display("  bytes seen 0x%08x%08x", high, low);
    check("bytes across the carry", {high, low} == preset_bytes + 1024 ? 32'd1 : 32'd0, 32'd1);
  endtask

  task automatic read_group(int group, output logic [NUM_ADAPTERS-1:0] adapters,
                            output logic [NUM_LANES-1:0] lanes);
    @(posedge clk);
    mc_adapter_table.read <= 1'b1;
    mc_adapter_table.address <= MCGROUP_W'(group);
    mc_lane_table.read <= 1'b1;
    mc_lane_table.address <= MCGROUP_W'(group);
    @(posedge clk);
    mc_adapter_table.read <= 1'b0;
    mc_lane_table.read <= 1'b0;
    @(negedge clk);
    adapters = mc_adapter_table.data;
    lanes = mc_lane_table.data;
  endtask

  task automatic apb_write(logic [15:0] address, logic [31:0] data, output logic error);
    @(posedge clk);
    paddr   <= address;
    pwdata  <= data;
    pwrite  <= 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pstrb   <= '1;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    error = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_read(logic [15:0] address, output logic [31:0] data, output logic error);
    @(posedge clk);
    paddr   <= address;
    pwrite  <= 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    data  = prdata;
    error = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Reset values and writable bits from the interface specification
  typedef struct {
    logic [15:0] address;
    logic [31:0] reset_value;
    logic [31:0] writable;
  } register_t;

  register_t registers[$] = '{
      '{16'h0000, 32'h42565801, 32'h00000000},
      '{16'h0004, 32'h00000001, 32'h00000000},
      '{16'h0008, 32'h00000000, 32'h0000ff7f},
      '{16'h0010, 32'h24000086, 32'h3fff00ff},
      '{16'h0014, 32'h00000000, 32'h0000ff7f},
      '{16'h0018, 32'h00000000, 32'h000000ff},
      '{16'h001C, 32'h00000000, 32'h00ffffff},
      '{16'h0020, 32'h00000000, 32'hffffffff},
      '{16'h0024, 32'h00000000, 32'hffffffff},
      '{16'h0028, 32'h00000000, 32'hffffffff},
      '{16'h002C, 32'h00000000, 32'hffffffff},
      '{16'h0030, 32'h10010100, 32'hffffffff},
      '{16'h0034, 32'h01010101, 32'hffffffff},
      '{16'h0038, 32'h01010101, 32'hffffffff},
      '{16'h003C, 32'h00000012, 32'h000000ff},
      '{16'h0040, 32'h28003000, 32'h7fff7fff},
      '{16'h0048, 32'h00004000, 32'h001fffff},
      '{16'h004C, 32'h00000400, 32'h0000ffff},
      '{16'h0050, 32'h20001000, 32'hffffffff},
      '{16'h0054, 32'h00080100, 32'h003f0fff},
      '{16'h0058, 32'h00003028, 32'h0000ffff},
      '{16'h005C, 32'h00010000, 32'h000fffff},
      '{16'h0060, 32'h00000400, 32'h000fffff},
      '{16'h0064, 32'h00000800, 32'h0000ffff},
      '{16'h0068, 32'h00010000, 32'h000fffff},
      '{16'h006C, 32'h04000000, 32'h0fffffff},
      '{16'h0070, 32'h04000400, 32'h0fff0fff},
      '{16'h0074, 32'h04000400, 32'h0fff0fff},
      '{16'h0078, 32'h04000400, 32'h0fff0fff},
      '{16'h007C, 32'h04000400, 32'h0fff0fff},
      '{16'h0080, 32'h04000400, 32'h0fff0fff},
      '{16'h0084, 32'h04000400, 32'h0fff0fff},
      '{16'h0088, 32'h04000400, 32'h0fff0fff},
      '{16'h008C, 32'h04000400, 32'h0fff0fff},
      '{16'h0090, 32'h00004000, 32'h0000ffff},
      '{16'h0094, 32'h00000800, 32'h00003fff},
      '{16'h0098, 32'h00001800, 32'h00003fff},
      '{16'h009C, 32'h00001E00, 32'h00003fff},
      '{16'h00A0, 32'h00000010, 32'h000000ff},
      '{16'h00A4, 32'h00000000, 32'h000000ff},
      '{16'h00A8, 32'h01010101, 32'hffffffff},
      '{16'h00AC, 32'h01010101, 32'hffffffff},
      '{16'h00C4, 32'h00000000, 32'h00001fff},
      '{16'h0100, 32'h00000000, 32'hffffffff},
      '{16'h0104, 32'h00000000, 32'hffffffff},
      '{16'h0108, 32'h00000000, 32'hffffffff},
      '{16'h010C, 32'h00000000, 32'hffffffff},
      '{16'h0110, 32'h00000000, 32'h000000ff},
      '{16'h018C, 32'h10000000, 32'hffff0001},
      '{16'h0190, 32'h00000000, 32'h0000007f},
      '{16'h01B4, 32'h00000000, 32'h00ffffff},
      '{16'h01C0, 32'h00000000, 32'h0fff0fff},
      '{16'h01C4, 32'h00000000, 32'h0fff0fff},
      '{16'h01C8, 32'h00000000, 32'h0fff0fff},
      '{16'h01CC, 32'h00000000, 32'h0fff0fff},
      '{16'h01D0, 32'h00000101, 32'h00001f1f},
      '{16'h01D4, 32'h00040000, 32'h001f7f01},
      '{16'h01D8, 32'h01804040, 32'hffffffff},
      '{16'h01DC, 32'h00000240, 32'h0000ffff}
  };

  initial begin
    logic [31:0] data;
    logic        error;
    logic [31:0] pattern;
    logic [NUM_ADAPTERS-1:0] adapters;
    logic [NUM_LANES-1:0] lanes;
    int          init_cycles;
    logic [31:0] low;
    logic [31:0] high;
    int          source_entries[4] = '{0, 5, 258, 511};

    rst_n      = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '1;
    hrx_events = '0;
    hlt_events = '0;
    rst_events = '0;
    lnk_events = '0;
    port_map.read = 1'b0;
    port_map.address = '0;
    hrx_tap = '0;
    htx_tap = '0;
    egress_slots = '0;
    egress_lanes_busy = '0;
    eps_events = '0;
    ingress_slots = '0;
    mcp_status = '0;
    mc_adapter_table.read = 1'b0;
    mc_adapter_table.address = '0;
    mc_lane_table.read = 1'b0;
    mc_lane_table.address = '0;
    repeat (5) @(posedge clk);

    // Refuse access during reset
    $display("test: access during reset");
    apb_read(16'h0000, data, error);
    check("PSLVERR in reset", 32'(error), 32'd1);
    check("PRDATA in reset", data, 32'd0);

    // Release reset and count initialization
    rst_n <= 1'b1;
    @(posedge clk);
    init_cycles = 0;
    while (!cfg.run) begin
      @(posedge clk);
      init_cycles++;
    end
    check("initialization cycles", 32'(init_cycles), 32'd16400);

    // Reset values
    $display("test: reset values");
    foreach (registers[index]) begin
      apb_read(registers[index].address, data, error);
      check($sformatf("reset value at 0x%04x", registers[index].address), data,
            registers[index].reset_value);
      check("no error after init", 32'(error), 32'd0);
    end

    // Port map entries start invalid
    $display("test: port map reset value");
    for (int port = 0; port < NUM_FPORTS; port++) begin
      apb_read(16'h2000 + 16'(4 * port), data, error);
      check($sformatf("port map reset value %0d", port), data, 32'd0);
    end
    for (int port = 0; port < NUM_FPORTS; port += 31) begin
      @(posedge clk);
      port_map.read <= 1'b1;
      port_map.address <= FPORT_W'(port);
      @(posedge clk);
      port_map.read <= 1'b0;
      @(negedge clk);
      check($sformatf("port map datapath reset value %0d", port), 32'(port_map.data), 32'd0);
    end

    // Write and read back each register with two patterns
    $display("test: write and read back");
    foreach (registers[index]) begin
      for (int round = 0; round < 2; round++) begin
        pattern = (round == 0) ? 32'ha5a5_5a5a : 32'h5a5a_a5a5;
        apb_write(registers[index].address, pattern, error);
        apb_read(registers[index].address, data, error);
        check($sformatf("read back at 0x%04x", registers[index].address), data,
              (registers[index].reset_value & ~registers[index].writable)
              | (pattern & registers[index].writable));
      end
    end

    // Configuration follows the registers
    $display("test: configuration fields");
    apb_write(16'h0008, 32'h0000_2a55, error);
    apb_write(16'h0010, 32'h0600_0049, error);
    apb_write(16'h0014, 32'h0000_5103, error);
    @(posedge clk);
    check("adapter id", 32'(cfg.adapter_id), 32'h55);
    check("restart number", 32'(cfg.restart_number), 32'h2a);
    check("cell size", 32'(cfg.cell_size), 32'(CELL_SIZE_192));
    check("credit size", 32'(cfg.credit_size), 32'(CREDIT_2048));
    check("classes", 32'(cfg.num_classes), 32'd4);
    check("max packet", 32'(cfg.max_packet), 32'h600);
    check("breakout", 32'(cfg.breakout), 32'h03);
    check("lane enable", 32'(cfg.lane_enable), 32'h51);

    // Port map through APB and the datapath port
    $display("test: port map");
    for (int port = 0; port < NUM_FPORTS; port += 37) begin
      apb_write(16'h2000 + 16'(4 * port), 32'(port * 13 % 2048), error);
    end
    for (int port = 0; port < NUM_FPORTS; port += 37) begin
      apb_read(16'h2000 + 16'(4 * port), data, error);
      check($sformatf("port map entry %0d", port), data, 32'(port * 13 % 2048));
      @(posedge clk);
      port_map.read <= 1'b1;
      port_map.address <= FPORT_W'(port);
      @(posedge clk);
      port_map.read <= 1'b0;
      @(negedge clk);
      check($sformatf("port map datapath %0d", port), 32'(port_map.data), 32'(port * 13 % 2048));
    end

    // Multicast groups start empty and take whole-entry writes
    $display("test: multicast group tables");
    for (int group = 0; group < NUM_MC_GROUPS; group += 409) begin
      read_group(group, adapters, lanes);
      check($sformatf("group %0d adapters after init", group), 32'(adapters != '0), 32'd0);
      check($sformatf("group %0d lanes after init", group), 32'(lanes), 32'd0);
    end
    for (int group = 5; group < NUM_MC_GROUPS; group += 613) begin
      for (int word = 0; word < 4; word++) begin
        apb_write(16'h0100 + 16'(4 * word), 32'(group * 2654435761 + word * 40503), error);
      end
      apb_write(16'h0110, 32'(group % 256), error);
      apb_write(16'h0114, 32'(group), error);
    end
    for (int group = 5; group < NUM_MC_GROUPS; group += 613) begin
      read_group(group, adapters, lanes);
      for (int word = 0; word < 4; word++) begin
        check($sformatf("group %0d adapters word %0d", group, word), adapters[32*word+:32],
              32'(group * 2654435761 + word * 40503));
      end
      check($sformatf("group %0d lanes", group), 32'(lanes), 32'(group % 256));
      check($sformatf("group %0d valid", group), 32'(mc_group_valid[group]), 32'd1);
      check($sformatf("group %0d neighbor not valid", group + 1), 32'(mc_group_valid[group+1]), 32'd0);
      read_group(group + 1, adapters, lanes);
      check($sformatf("group %0d untouched", group + 1), 32'(adapters != '0 || lanes != '0), 32'd0);
    end

    // Host statistics against an independent count
    $display("test: host statistics");
    foreach (expected_packets[direction, entry]) begin
      expected_packets[direction][entry] = 0;
      expected_bytes[direction][entry] = 0;
    end
    host_traffic(20000, 32'd7);
    for (int direction = 0; direction < 2; direction++) begin
      for (int entry = 0; entry < NUM_EQUEUES; entry++) begin
        logic [15:0] base;
        logic [31:0] low;
        logic [31:0] high;
        base = 16'h3000 + 16'(direction * 16'h400) + 16'(entry * 16);
        apb_read(base, low, error);
        apb_read(base + 16'h4, high, error);
        check($sformatf("packets direction %0d entry %0d", direction, entry), low,
              expected_packets[direction][entry][31:0]);
        check($sformatf("packets high direction %0d entry %0d", direction, entry), high,
              expected_packets[direction][entry][63:32]);
        apb_read(base + 16'h8, low, error);
        apb_read(base + 16'hC, high, error);
        check($sformatf("bytes direction %0d entry %0d", direction, entry), low,
              expected_bytes[direction][entry][31:0]);
        check($sformatf("bytes high direction %0d entry %0d", direction, entry), high,
              expected_bytes[direction][entry][63:32]);
      end
    end

    // Carry into the high words of a busy entry
    $display("test: statistics carry into the high word");
    stats_carry();

    // Per-source reorder counters, low word then the kept high word
    $display("test: per-source reorder counter decode");
    foreach (source_entries[index]) begin
      int entry;
      entry = source_entries[index];
      apb_read(16'h4000 + 16'(8 * entry), low, error);
      check($sformatf("source counter %0d low", entry), low, source_value(entry)[31:0]);
      apb_read(16'h3004, high, error);
      check($sformatf("source counter %0d high through any high offset", entry), high,
            source_value(entry)[63:32]);
    end

    // Egress occupancy and its high-water mark
    $display("test: egress high-water mark");
    egress_slots <= ECOUNT_W'(900);
    @(posedge clk);
    egress_slots <= ECOUNT_W'(300);
    repeat (2) @(posedge clk);
    apb_read(16'h00D0, data, error);
    check("EGR_OCCUPANCY", data, 32'd300);
    apb_read(16'h00D4, data, error);
    check("EGR_HIGH_WATER", data, 32'd900);
    apb_write(16'h00D4, 32'd0, error);
    apb_read(16'h00D4, data, error);
    check("EGR_HIGH_WATER restarted", data, 32'd300);

    // Lanes that hold egress packets
    $display("test: egress lane busy bits");
    egress_lanes_busy <= 8'b1010_0110;
    @(posedge clk);
    apb_read(16'h00E4, data, error);
    check("EGR_LANE_BUSY", data, 32'h0000_00a6);
    egress_lanes_busy <= '0;
    @(posedge clk);
    apb_read(16'h00E4, data, error);
    check("EGR_LANE_BUSY clear", data, 32'd0);

    // Drops at host transmit count in the last global counter
    $display("test: host transmit drop counter");
    repeat (3) begin
      eps_events.packet_dropped <= 1'b1;
      @(posedge clk);
      eps_events.packet_dropped <= 1'b0;
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    apb_read(16'h10C8, data, error);
    check("EPS_DROPS", data, 32'd3);
    apb_read(16'h10CC, data, error);
    check("address past the global counters", data, 32'd0);

    // Ingress occupancy and its high-water mark
    $display("test: ingress high-water mark");
    ingress_slots <= ICOUNT_W'(16384);
    @(posedge clk);
    ingress_slots <= ICOUNT_W'(5000);
    repeat (2) @(posedge clk);
    apb_read(16'h00D8, data, error);
    check("ING_OCCUPANCY", data, 32'd5000);
    apb_read(16'h00DC, data, error);
    check("ING_HIGH_WATER", data, 32'd16384);
    apb_write(16'h00DC, 32'd0, error);
    apb_read(16'h00DC, data, error);
    check("ING_HIGH_WATER restarted", data, 32'd5000);

    // An empty adapter set makes a group invalid again
    for (int word = 0; word < 4; word++) apb_write(16'h0100 + 16'(4 * word), 32'd0, error);
    apb_write(16'h0114, 32'd5, error);
    @(posedge clk);
    check("group 5 invalid after an empty write", 32'(mc_group_valid[5]), 32'd0);
    check("group 618 still valid", 32'(mc_group_valid[618]), 32'd1);

    // Permit pool check, free counts and status
    $display("test: permit pool check");
    apb_write(16'h01D4, 32'h0, error);
    apb_write(16'h0018, 32'hff, error);
    apb_write(16'h0010, 32'h2400_0086, error);
    mcp_status.free = 32'h7654_3210;
    mcp_status.reset_wait = 1'b1;
    apb_write(16'h00C0, 32'hfff, error);
    apb_read(16'h01E0, data, error);
    check("MCP_FREE", data, 32'h7654_3210);
    apb_write(16'h01D4, 32'h0004_0001, error);
    repeat (4) @(posedge clk);
    check("permits on with a pool of 1,152 slots", 32'(cfg.mc_permit_enable), 32'd1);
    apb_read(16'h01E4, data, error);
    check("MCP_STATUS on", data, 32'h0480_0005);
    apb_write(16'h01D4, 32'h000f_0001, error);
    repeat (4) @(posedge clk);
    check("permits off with a pool of 4,320 slots", 32'(cfg.mc_permit_enable), 32'd0);
    apb_read(16'h01E4, data, error);
    check("MCP_STATUS refused", data, 32'h10e0_0006);
    apb_read(16'h00C0, data, error);
    check("IRQ_STATUS permit refused", data, 32'h800);
    apb_write(16'h0018, 32'h0f, error);
    repeat (4) @(posedge clk);
    check("permits on with fewer lossless classes", 32'(cfg.mc_permit_enable), 32'd1);
    apb_write(16'h01D4, 32'h0, error);
    apb_write(16'h0018, 32'h0, error);
    apb_write(16'h00C0, 32'hfff, error);
    apb_write(16'h00C8, 32'h8000_0000, error);
    mcp_status = '0;

    // Counters and interrupts
    $display("test: counters and interrupts");
    apb_write(16'h00C4, 32'h0000_0005, error);
    for (int count = 0; count < 7; count++) begin
      @(posedge clk);
      hrx_events.packet_in <= 1'b1;
      hrx_events.drop_error <= (count < 2);
      lnk_events[9].crc_error <= 1'b1;
      @(posedge clk);
      hrx_events <= '0;
      lnk_events <= '0;
    end
    repeat (4) @(posedge clk);
    apb_read(16'h1000, data, error);
    check("HRX_PACKETS", data, 32'd7);
    apb_read(16'h1014, data, error);
    check("HRX_DROP_ERROR", data, 32'd2);
    apb_read(16'h1100 + 16'h40 * 9 + 16'hC, data, error);
    check("LNK_CRC_ERRORS link 9", data, 32'd7);
    apb_read(16'h00C0, data, error);
    check("IRQ_STATUS", data, 32'h14);
    check("irq asserted", 32'(irq), 32'd1);
    apb_read(16'h00C8, data, error);
    check("ERR_FIRST host drop", data, 32'h8000_0200);
    apb_write(16'h00C8, 32'h8000_0000, error);
    apb_read(16'h00C8, data, error);
    check("ERR_FIRST cleared", data, 32'h0);
    @(posedge clk);
    lnk_events[11].hec_error <= 1'b1;
    lnk_events[6].hec_error <= 1'b1;
    @(posedge clk);
    lnk_events <= '0;
    repeat (2) @(posedge clk);
    apb_read(16'h00C8, data, error);
    check("ERR_FIRST link error on the lowest link", data, 32'h8000_0406);
    apb_write(16'h00C0, 32'h14, error);
    repeat (2) @(posedge clk);
    apb_read(16'h00C0, data, error);
    check("IRQ_STATUS cleared", data, 32'h0);
    check("irq released", 32'(irq), 32'd0);

    // Peer reset ended at its limit
    $display("test: restart time-out cause");
    apb_write(16'h00C8, 32'h8000_0000, error);
    apb_write(16'h00C4, 32'h0000_1000, error);
    apb_read(16'h00C4, data, error);
    check("IRQ_ENABLE bit 12", data, 32'h1000);
    @(posedge clk);
    rst_events.restart_timeout <= 1'b1;
    rst_events.timeout_adapter <= ADAPTER_W'(93);
    @(posedge clk);
    rst_events <= '0;
    repeat (2) @(posedge clk);
    apb_read(16'h00C0, data, error);
    check("IRQ_STATUS restart time-out", data, 32'h1000);
    check("irq asserted by the time-out", 32'(irq), 32'd1);
    apb_read(16'h00C8, data, error);
    check("ERR_FIRST restart time-out of adapter 93", data, 32'h805D_0C00);
    apb_read(16'h10A8, data, error);
    check("RESTART_TIMEOUTS", data, 32'd1);

    // Take a lower cause of the same cycle as the first error, without the adapter
    apb_write(16'h00C8, 32'h8000_0000, error);
    @(posedge clk);
    rst_events.restart_new <= 1'b1;
    rst_events.restart_timeout <= 1'b1;
    rst_events.timeout_adapter <= ADAPTER_W'(17);
    @(posedge clk);
    rst_events <= '0;
    repeat (2) @(posedge clk);
    apb_read(16'h00C8, data, error);
    check("ERR_FIRST restart beside a time-out", data, 32'h8000_0900);
    apb_read(16'h00C0, data, error);
    check("IRQ_STATUS restart and time-out", data, 32'h1200);

    // Clear the time-out cause and keep the first-error record
    apb_write(16'h00C0, 32'h1000, error);
    repeat (2) @(posedge clk);
    apb_read(16'h00C0, data, error);
    check("IRQ_STATUS time-out cleared", data, 32'h0200);
    check("irq released after the time-out", 32'(irq), 32'd0);
    apb_read(16'h10A8, data, error);
    check("RESTART_TIMEOUTS after two", data, 32'd2);
    apb_write(16'h00C0, 32'h1fff, error);
    apb_write(16'h00C8, 32'h8000_0000, error);
    apb_write(16'h00C4, 32'h0, error);

    // Reset in the middle of use, then an access in the first cycle after it
    $display("test: reset and first access after it");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    apb_read(16'h0008, data, error);
    check("PSLVERR right after reset", 32'(error), 32'd1);
    wait (cfg.run);
    apb_read(16'h0008, data, error);
    check("ADAPTER back to reset value", data, 32'h0);
    check("no error after init", 32'(error), 32'd0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

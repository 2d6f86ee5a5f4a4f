// Health monitor and message merge unit testbench

`timescale 1ns / 1ps

module tb_hlt;
  import bvx_pkg::*;

  localparam longint WATCHDOG_CYCLES = 200000;
  localparam int REMOVAL_CYCLES = 3;

  logic        clk;
  logic        rst_n;
  config_t     cfg;
  longint      cycle;
  hlt_events_t events;
  hlt_status_t status;
  logic        merge_dropped;
  logic [NUM_CLASSES-1:0] mc_stopped;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] pause_received;
  int pause_percent;

  bvx_link_health_if health[NUM_LINKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_reach_if reach (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_msg_if link_msg[NUM_LINKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_msg_if grant_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_msg_if status_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_hlt u_hlt (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .link(health),
      .reach(reach),
      .events(events),
      .status(status)
  );

  // Multicast pause source, driven from the congestion vector below
  logic [NUM_CLASSES-1:0] congested;
  logic                   pause_send;
  logic [NUM_CLASSES-1:0] pause_classes;

  bvx_mc_pause u_mc_pause (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .congested(congested),
      .send(pause_send),
      .classes(pause_classes)
  );

  // Restart messages are not enabled in this testbench
  bvx_msg_if restart_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign restart_out.ready = 1'b1;

  bvx_msg_if permit_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign permit_out.ready = 1'b1;

  bvx_msg_merge u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .link_msg(link_msg),
      .pause_received(pause_received),
      .grant_out(grant_out),
      .status_out(status_out),
      .restart_out(restart_out),
      .permit_out(permit_out),
      .mc_stopped(mc_stopped),
      .dropped(merge_dropped)
  );

  // Testbench copies of the link reports, copied to the interfaces every cycle
  logic          [NUM_LINKS-1:0]                   lock;
  logic          [NUM_LINKS-1:0]                   reach_pulse;
  logic          [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] reach_bitmap;
  logic          [NUM_LINKS-1:0]                   error_pulse;
  logic          [NUM_LINKS-1:0]                   peer_xoff;
  logic          [NUM_LINKS-1:0]                   tx_empty;
  logic          [NUM_LINKS-1:0]                   up_seen;
  logic          [NUM_LINKS-1:0]                   usable_seen;
  logic          [NUM_LINKS-1:0]                   flush_seen;
  int                                              up_events            [NUM_LINKS];
  int                                              down_events          [NUM_LINKS];

  // Message merge stimulus
  logic          [NUM_LINKS-1:0]                   offer_valid;
  logic          [NUM_LINKS-1:0]                   offer_taken;
  peer_message_t                                   offer                [NUM_LINKS];
  logic          [NUM_LINKS-1:0]                   offer_ready;
  int                                              offer_percent;
  int                                              offer_budget         [NUM_LINKS];
  int                                              grant_ready_percent;
  int                                              status_ready_percent;
  peer_message_t                                   expect_grant         [NUM_LINKS] [$];
  peer_message_t                                   expect_status        [NUM_LINKS] [$];
  int                                              others_sent;
  int                                              pauses_sent;
  longint                                          stop_until           [NUM_CLASSES];
  int                                              stopped_cycles;
  int                                              others_counted;
  int                                              grants_seen;
  int                                              statuses_seen;
  int                                              since_served         [NUM_LINKS];
  int                                              max_wait;

  // Error window reference, stepped like the spec's fixed windows from reset
  int                                              window_left;

  int                                              errors;
  int                                              test_errors;
  int                                              tests_passed;
  int                                              tests_failed;

  // Report a mismatch
  function automatic void fail(string text);
    errors++;
    test_errors++;
    if (test_errors <= 10) $display("[tb_hlt] cycle %0d ERROR %s", cycle, text);
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[tb_hlt] watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
      $finish;
    end
  end

  // Drive the link reports and the message channels
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_drive
    assign health[link].block_lock     = lock[link];
    assign health[link].reach_valid    = reach_pulse[link];
    assign health[link].reach_plane    = PLANE_W'(link / LINKS_PER_PLANE);
    assign health[link].reach_adapters = reach_bitmap[link];
    assign health[link].hec_error      = 1'b0;
    assign health[link].crc_error      = error_pulse[link];
    assign health[link].cell_good      = 1'b0;
    assign health[link].tx_empty       = tx_empty[link];
    assign health[link].peer_xoff      = peer_xoff[link];
    assign health[link].local_xoff     = 1'b0;
    assign up_seen[link]               = health[link].up;
    assign flush_seen[link]            = health[link].flush;
    assign link_msg[link].valid        = offer_valid[link];
    assign link_msg[link].message      = offer[link];
    assign offer_ready[link]           = link_msg[link].ready;
  end

  assign usable_seen = reach.usable;

  // Track the error windows from reset
  always @(posedge clk) begin
    if (!rst_n) window_left <= 0;
    else if (window_left == 0) window_left <= (cfg.hlt_error_window == 0) ? 0 : int'(cfg.hlt_error_window) - 1;
    else window_left <= window_left - 1;
  end

  // New message for one link, of a random type
  function automatic void new_offer(int link);
    int kind;
    offer[link].message = message_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    offer[link].peer = ADAPTER_W'($urandom());
    kind = $urandom_range(10, 0);
    offer[link].message.msg_type = (kind < 4) ? MSG_GRANT : (kind < 8) ? MSG_FLOW_STATUS
                                 : (kind == 8) ? MSG_RESTART : (kind == 9) ? MSG_MC_PAUSE : MSG_NONE;
    offer_valid[link] = 1'b1;
  endfunction

  // Drive at the falling edge, sample before the rising edge
  always begin
    @(posedge clk);
    #0.2;
    reach_pulse = '0;
    error_pulse = '0;
  end

  always begin
    @(negedge clk);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (offer_taken[link]) offer_valid[link] = 1'b0;
      offer_taken[link] = 1'b0;
      if (!offer_valid[link] && offer_budget[link] > 0 && $urandom_range(
              99, 0
          ) < offer_percent) begin
        new_offer(link);
      end
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      pause_received[link] = ($urandom_range(999, 0) < pause_percent)
          ? NUM_CLASSES'($urandom_range(255, 0) & $urandom_range(255, 0)) : '0;
    end
    grant_out.ready  = ($urandom_range(99, 0) < grant_ready_percent);
    status_out.ready = ($urandom_range(99, 0) < status_ready_percent);
    #0.5;
    if (rst_n) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (mc_stopped[class_index] !== (cycle <= stop_until[class_index]))
          fail($sformatf("class %0d multicast stop %b, expected until cycle %0d", class_index,
                         mc_stopped[class_index], stop_until[class_index]));
      end
      stopped_cycles += int'(mc_stopped != '0);
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (pause_received[link] != '0) pauses_sent++;
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (pause_received[link][class_index]) stop_until[class_index] = cycle + longint'(cfg.lnk_pause_expiry);
        end
      end
      for (int link = 0; link < NUM_LINKS; link++) begin
        since_served[link] += int'(offer_valid[link]);
        if (offer_valid[link] && offer_ready[link]) begin
          if (since_served[link] > max_wait) max_wait = since_served[link];
          since_served[link] = 0;
          case (offer[link].message.msg_type)
            MSG_GRANT: expect_grant[link].push_back(offer[link]);
            MSG_FLOW_STATUS: expect_status[link].push_back(offer[link]);
            default: others_sent++;
          endcase
          offer_taken[link] = 1'b1;
          offer_budget[link]--;
        end
      end
      if (grant_out.valid && grant_out.ready) check_output(grant_out.message, 1);
      if (status_out.valid && status_out.ready) check_output(status_out.message, 0);
      others_counted += int'(merge_dropped);
      for (int link = 0; link < NUM_LINKS; link++) begin
        up_events[link] += int'(events.link_up[link]);
        down_events[link] += int'(events.link_down[link]);
      end
    end
  end

  // Match a merged message to the head of one link's queue
  function automatic void check_output(peer_message_t item, bit is_grant);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (is_grant && expect_grant[link].size() != 0 && expect_grant[link][0] == item) begin
        void'(expect_grant[link].pop_front());
        grants_seen++;
        return;
      end
      if (!is_grant && expect_status[link].size() != 0 && expect_status[link][0] == item) begin
        void'(expect_status[link].pop_front());
        statuses_seen++;
        return;
      end
    end
    fail($sformatf("%s %h matches no link in order", is_grant ? "grant" : "flow status", item));
  endfunction

  // Reset and bring every knob to its quiet state
  task automatic reset_all(int error_window = 0, int error_threshold = 0);
    rst_n = 1'b0;
    cfg = '0;
    cfg.hlt_error_window = 20'(error_window);
    cfg.hlt_error_threshold = 8'(error_threshold);
    cfg.run = 1'b1;
    cfg.link_enable = '1;
    cfg.plane_enable = '1;
    cfg.active_adapters = '1;
    cfg.hlt_return_hold = 20'd100;
    cfg.hlt_reach_timeout = 20'd0;
    lock = '0;
    reach_pulse = '0;
    error_pulse = '0;
    peer_xoff = '0;
    tx_empty = '1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      reach_bitmap[link] = '0;
      up_events[link] = 0;
      down_events[link] = 0;
      offer_budget[link] = 0;
      expect_grant[link].delete();
      expect_status[link].delete();
      since_served[link] = 0;
    end
    offer_valid = '0;
    offer_taken = '0;
    offer_percent = 0;
    pause_percent = 0;
    pause_received = '0;
    congested = '0;
    grant_ready_percent = 100;
    status_ready_percent = 100;
    others_sent = 0;
    pauses_sent = 0;
    stopped_cycles = 0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) stop_until[class_index] = 0;
    others_counted = 0;
    grants_seen = 0;
    statuses_seen = 0;
    max_wait = 0;
    test_errors = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic finish_test(string name);
    if (test_errors == 0) begin
      tests_passed++;
      $display("[tb_hlt] cycle %0d PASS %s", cycle, name);
    end else begin
      tests_failed++;
      $display("[tb_hlt] cycle %0d FAIL %s (%0d errors)", cycle, name, test_errors);
    end
    test_errors = 0;
  endtask

  // Send one reach cell report on a link
  task automatic send_reach(int link, logic [NUM_ADAPTERS-1:0] bitmap);
    reach_bitmap[link] = bitmap;
    reach_pulse[link]  = 1'b1;
  endtask

  // Wait until a link's usable bit takes a value, and return the cycles waited
  task automatic wait_usable(int link, logic value, int limit, output int waited);
    waited = 0;
    while (usable_seen[link] !== value && waited <= limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Lock, reach and hold bring links up
  task automatic test_bring_up();
    int waited;
    logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] bitmaps;
    reset_all();
    repeat (50) @(negedge clk);
    if (usable_seen != 0 || flush_seen != '1) fail("links usable or not flushed before lock");
    lock = '1;
    repeat (50) @(negedge clk);
    if (usable_seen != 0) fail("link usable without a reach cell");
    for (int link = 0; link < NUM_LINKS; link++) begin
      bitmaps[link] = {$urandom(), $urandom(), $urandom(), $urandom()};
      send_reach(link, bitmaps[link]);
    end
    wait_usable(0, 1'b1, 200, waited);
    if (waited < 100 || waited > 100 + REMOVAL_CYCLES + 1)
      fail($sformatf("link up after %0d cycles", waited));
    repeat (5) @(negedge clk);
    if (usable_seen != '1 || flush_seen != 0) fail("not every link usable");
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (reach.adapters[link] != bitmaps[link]) fail($sformatf("reach table of link %0d", link));
      if (up_events[link] != 1) fail($sformatf("link %0d up events %0d", link, up_events[link]));
      if (reach.multicast_usable[link] != (bitmaps[link] == '1))
        fail("multicast mask with random bitmaps");
    end
    finish_test("bring_up");
  endtask

  // Loss of lock removes a link within a few cycles and it returns by itself
  task automatic test_lock_loss();
    int waited;
    for (int link = 0; link < NUM_LINKS; link++) send_reach(link, '1);
    @(negedge clk);
    lock[5] = 1'b0;
    wait_usable(5, 1'b0, 20, waited);
    if (waited > REMOVAL_CYCLES) fail($sformatf("removal took %0d cycles", waited));
    if (!flush_seen[5]) fail("failed link not flushed");
    if (usable_seen[4] !== 1'b1 || usable_seen[6] !== 1'b1) fail("neighbours disturbed");
    repeat (2) @(negedge clk);
    if (down_events[5] != 1) fail("link down not reported once");
    repeat (20) @(negedge clk);
    lock[5] = 1'b1;
    repeat (400) @(negedge clk);
    if (usable_seen[5]) fail("link returned without a fresh reach cell");
    send_reach(5, '1);
    wait_usable(5, 1'b1, 300, waited);
    if (waited < 100 || waited > 100 + REMOVAL_CYCLES + 1)
      fail($sformatf("return after %0d cycles", waited));
    if (up_events[5] != 2) fail("link up not reported on return");
    finish_test("lock_loss_and_return");
  endtask

  // Errors during the hold restart it
  task automatic test_hold_errors();
    int waited;
    lock[9] = 1'b0;
    repeat (5) @(negedge clk);
    lock[9] = 1'b1;
    repeat (5) @(negedge clk);
    send_reach(9, '1);
    repeat (60) @(negedge clk);
    error_pulse[9] = 1'b1;
    wait_usable(9, 1'b1, 300, waited);
    if (waited < 100 || waited > 100 + REMOVAL_CYCLES + 1)
      fail($sformatf("up %0d cycles after the error", waited));
    finish_test("hold_restarts_on_error");
  endtask

  // Check that a link stays in service, masked and unflushed, while it drains
  task automatic expect_draining(int link, string text);
    if (usable_seen[link] !== 1'b0) fail($sformatf("%s: link %0d still usable", text, link));
    if (flush_seen[link] !== 1'b0) fail($sformatf("%s: link %0d flushed with cells in flight", text, link));
    if (status.drained[link] !== 1'b0) fail($sformatf("%s: link %0d reported drained", text, link));
  endtask

  // Software removal masks a link at once, waits for its cells and then reports it drained
  task automatic test_software_removal();
    int waited;
    int downs_before;

    // Remove link 3 with cells in flight
    downs_before = down_events[3];
    tx_empty[3] = 1'b0;
    cfg.link_enable[3] = 1'b0;
    wait_usable(3, 1'b0, 20, waited);
    if (waited > REMOVAL_CYCLES) fail($sformatf("link enable took %0d cycles", waited));
    for (int step = 0; step < 300; step++) begin
      @(negedge clk);
      expect_draining(3, "link drain");
      if (status.in_service[3]) fail("draining link shown in service");
    end
    tx_empty[3] = 1'b1;
    waited = 0;
    while (!status.drained[3] && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    if (!status.drained[3] || waited > 4) fail($sformatf("drained after %0d cycles", waited));
    if (usable_seen[4] !== 1'b1 || usable_seen[2] !== 1'b1) fail("neighbours disturbed");

    // Remove plane 5, one link busy and one idle
    tx_empty[10] = 1'b0;
    cfg.plane_enable[5] = 1'b0;
    repeat (REMOVAL_CYCLES + 2) @(negedge clk);
    if (!status.drained[11]) fail("idle link of a removed plane not drained");
    for (int step = 0; step < 100; step++) begin
      @(negedge clk);
      expect_draining(10, "plane drain");
    end
    tx_empty[10] = 1'b1;
    repeat (5) @(negedge clk);
    if (!status.drained[10]) fail("busy link of a removed plane not drained");

    // An empty flag that flickers for one cycle does not end the drain
    tx_empty[6] = 1'b0;
    cfg.link_enable[6] = 1'b0;
    repeat (10) @(negedge clk);
    tx_empty[6] = 1'b1;
    @(negedge clk);
    tx_empty[6] = 1'b0;
    repeat (10) @(negedge clk);
    expect_draining(6, "flicker");

    // Lock lost while draining is a fault and flushes the rest
    lock[6] = 1'b0;
    repeat (3) @(negedge clk);
    if (!flush_seen[6]) fail("link that lost lock while draining not flushed");
    if (status.drained[6]) fail("flushed link reported drained before its buffer emptied");
    tx_empty[6] = 1'b1;
    repeat (3) @(negedge clk);
    if (!status.drained[6]) fail("flushed link not drained");
    if (down_events[6] != 1) fail("lock loss while draining not counted as a fault");
    if (down_events[3] != downs_before || down_events[10] != 0 || down_events[11] != 0)
      fail("software removal counted as a fault");

    // Enable again before the drain ends keeps the link in service
    tx_empty[8] = 1'b0;
    cfg.link_enable[8] = 1'b0;
    repeat (20) @(negedge clk);
    expect_draining(8, "short drain");
    cfg.link_enable[8] = 1'b1;
    wait_usable(8, 1'b1, 20, waited);
    if (waited > REMOVAL_CYCLES) fail("re-enabled draining link slow to return");
    tx_empty[8] = 1'b1;

    // Return waits for the hold that started when the drain ended
    cfg.link_enable[3] = 1'b1;
    cfg.plane_enable[5] = 1'b1;
    wait_usable(3, 1'b1, 300, waited);
    if (waited > 100 + REMOVAL_CYCLES) fail($sformatf("link 3 returned after %0d cycles", waited));
    wait_usable(10, 1'b1, 300, waited);
    repeat (REMOVAL_CYCLES) @(negedge clk);
    if (usable_seen[10] !== 1'b1 || usable_seen[11] !== 1'b1) fail("plane did not return");
    if (!status.in_service[3] || status.drained[3]) fail("returned link status");

    // A link enabled right after its drain waits the whole hold
    cfg.link_enable[4] = 1'b0;
    wait_usable(4, 1'b0, 20, waited);
    repeat (4) @(negedge clk);
    if (!status.drained[4]) fail("idle link not drained");
    cfg.link_enable[4] = 1'b1;
    wait_usable(4, 1'b1, 300, waited);
    if (waited < 90 || waited > 100 + REMOVAL_CYCLES)
      fail($sformatf("link enabled after its drain returned in %0d cycles", waited));

    // Link 6 lost lock, so it needs lock, a reach cell and the hold
    lock[6] = 1'b1;
    cfg.link_enable[6] = 1'b1;
    repeat (200) @(negedge clk);
    if (usable_seen[6]) fail("link returned without a reach cell after lock loss");
    send_reach(6, '1);
    wait_usable(6, 1'b1, 300, waited);
    repeat (REMOVAL_CYCLES) @(negedge clk);
    if (usable_seen != '1) fail("not every link back in service");
    finish_test("software_removal");
  endtask

  // A reset of one edge takes every link out of service, also one that still drains, and the links
  // come back only through lock, a reach cell and the hold
  task automatic test_one_edge_reset();
    int waited;
    reset_all();
    bring_all_up();
    tx_empty[3] = 1'b0;
    cfg.link_enable[3] = 1'b0;
    repeat (REMOVAL_CYCLES + 2) @(negedge clk);
    expect_draining(3, "drain before the reset");

    // Hold rst_n low for a single rising edge
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    if (usable_seen != 0 || flush_seen != '1) fail("links usable or not flushed after a reset of one edge");
    if (status.in_service != 0) fail("links in service after a reset of one edge");
    repeat (5) @(negedge clk);
    if (status.drained != tx_empty)
      fail($sformatf("drained %h after the reset with transmit empty %h", status.drained, tx_empty));

    // Bring the links up again
    tx_empty[3] = 1'b1;
    cfg.link_enable[3] = 1'b1;
    repeat (50) @(negedge clk);
    if (usable_seen != 0) fail("link usable after the reset without a reach cell");
    for (int link = 0; link < NUM_LINKS; link++) send_reach(link, '1);
    wait_usable(0, 1'b1, 300, waited);
    if (waited < 100 || waited > 100 + REMOVAL_CYCLES + 1)
      fail($sformatf("link up %0d cycles after its reach cell", waited));
    repeat (REMOVAL_CYCLES) @(negedge clk);
    if (usable_seen != '1) fail("links did not return after the reset");
    finish_test("one_edge_reset");
  endtask

  // Multicast mask follows reachability of the active set
  task automatic test_multicast_mask();
    logic [NUM_ADAPTERS-1:0] active;
    active = {$urandom(), $urandom(), $urandom(), $urandom()};
    cfg.active_adapters = active;
    for (int link = 0; link < NUM_LINKS; link++) begin
      send_reach(link, (link % 3 == 0) ? (active & ~(128'h1 << link)) : (active | 128'h5));
    end
    repeat (REMOVAL_CYCLES) @(negedge clk);
    for (int link = 0; link < NUM_LINKS; link++) begin
      logic expected;
      expected = (link % 3 != 0) || !active[link];
      if (reach.multicast_usable[link] != expected)
        fail($sformatf("multicast mask of link %0d", link));
    end
    cfg.active_adapters = '1;
    finish_test("multicast_mask");
  endtask

  // Links go down when reach cells stop
  task automatic test_reach_timeout();
    int waited;
    cfg.hlt_reach_timeout = 20'd500;
    for (int i = 0; i < 6; i++) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (link != 7) send_reach(link, '1);
      end
      repeat (200) @(negedge clk);
    end
    if (usable_seen[7]) fail("silent link still usable");
    if (usable_seen != ~(16'h1 << 7)) fail("refreshed links dropped");
    if (down_events[7] != 1) fail("reach timeout not reported");
    peer_xoff = 16'ha5c3;
    @(negedge clk);
    #0.5;
    if (reach.peer_xoff != 16'ha5c3) fail("peer xoff not passed to the sprayer");
    cfg.hlt_reach_timeout = 20'd0;
    finish_test("reach_timeout");
  endtask

  // Random adapter set
  function automatic logic [NUM_ADAPTERS-1:0] random_adapters();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Compare the sprayer view with the tables the testbench sent
  task automatic check_reach_view(logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] expected, string text);
    logic [NUM_ADAPTERS-1:0] reachable;
    reachable = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (reach.adapters[link] !== expected[link]) fail($sformatf("%s: table of link %0d", text, link));
      if (reach.unreached[link] !== (cfg.active_adapters & ~expected[link]))
        fail($sformatf("%s: unreached set of link %0d", text, link));
      if (reach.multicast_usable[link] !== (usable_seen[link]
          && ((expected[link] & cfg.active_adapters) == cfg.active_adapters)))
        fail($sformatf("%s: multicast mask of link %0d", text, link));
      if (usable_seen[link]) reachable |= expected[link];
    end
    if (reach.reachable !== reachable) fail($sformatf("%s: reachable set", text));
  endtask

  // Reachability ages out, clears the table and feeds the per-link adapter sets
  task automatic test_reach_aging();
    logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] sent;
    logic [NUM_LINKS-1:0][NUM_ADAPTERS-1:0] expected;
    int waited;
    longint silent_since;
    reset_all();
    cfg.hlt_reach_timeout = 20'd400;
    cfg.active_adapters = random_adapters();
    lock = '1;
    repeat (5) @(negedge clk);
    for (int link = 0; link < NUM_LINKS; link++) begin
      sent[link] = random_adapters() | ((link % 2 == 0) ? cfg.active_adapters : '0);
      send_reach(link, sent[link]);
    end
    silent_since = cycle;
    wait_usable(0, 1'b1, 300, waited);
    repeat (REMOVAL_CYCLES) @(negedge clk);
    check_reach_view(sent, "bring-up");

    // Links 5 and 12 are taken out by software, and links 2, 5 and 9 stop getting reach cells
    cfg.link_enable[5]  = 1'b0;
    cfg.link_enable[12] = 1'b0;
    for (int round = 0; round < 12; round++) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (link == 2 || link == 5 || link == 9) continue;
        sent[link] = random_adapters() | ((round % 2 == 0) ? cfg.active_adapters : '0);
        send_reach(link, sent[link]);
      end
      if (round == 6) cfg.active_adapters = random_adapters();
      repeat (50) @(negedge clk);
      expected = sent;
      if (cycle - silent_since > 405) begin
        expected[2] = '0;
        expected[5] = '0;
        expected[9] = '0;
      end
      if (cycle - silent_since < 395 || cycle - silent_since > 405)
        check_reach_view(expected, $sformatf("round %0d", round));
      repeat (100) @(negedge clk);
    end
    if (down_events[2] != 1 || down_events[9] != 1) fail("silent links not taken out once");
    if (down_events[5] != 0) fail("aging of a link out of service counted as a fault");
    if (!status.drained[5] || !status.drained[12]) fail("links out of service not drained");

    // A refreshed link returns at once, an aged one waits for a reach cell and the hold
    cfg.link_enable[5]  = 1'b1;
    cfg.link_enable[12] = 1'b1;
    repeat (REMOVAL_CYCLES + 1) @(negedge clk);
    if (!usable_seen[12]) fail("refreshed link did not return at once");
    repeat (200) @(negedge clk);
    if (usable_seen[5] || usable_seen[2] || usable_seen[9]) fail("aged link returned without a reach cell");
    send_reach(5, sent[5]);
    wait_usable(5, 1'b1, 300, waited);
    if (waited < 100 || waited > 100 + REMOVAL_CYCLES + 1) fail($sformatf("aged link returned after %0d", waited));
    cfg.hlt_reach_timeout = 20'd0;
    cfg.active_adapters = '1;
    finish_test("reach_aging");
  endtask

  // Bring every link up with full reachability
  task automatic bring_all_up();
    int waited;
    lock = '1;
    repeat (5) @(negedge clk);
    for (int link = 0; link < NUM_LINKS; link++) send_reach(link, '1);
    wait_usable(0, 1'b1, 300, waited);
    repeat (REMOVAL_CYCLES) @(negedge clk);
    if (usable_seen != '1) fail("links not up before the error test");
  endtask

  // Errors over the threshold within a window take a link out, checked cycle by cycle
  task automatic test_error_rate(int window, int threshold, int cycles);
    int count [NUM_LINKS];
    int percent [NUM_LINKS];
    bit model_up [NUM_LINKS];
    int faults;
    reset_all(window, threshold);
    bring_all_up();
    for (int link = 0; link < NUM_LINKS; link++) begin
      count[link] = 0;
      model_up[link] = 1'b1;
      percent[link] = (link % 4 == 0) ? 0 : $urandom_range(2 * threshold * 100 / window + 1, 1);
      up_events[link] = 0;
      down_events[link] = 0;
    end
    faults = 0;
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (usable_seen[link] !== model_up[link])
          fail($sformatf("link %0d usable %b, the window model says %b", link, usable_seen[link],
                         model_up[link]));
      end

      // Draw this cycle's errors and step the reference
      for (int link = 0; link < NUM_LINKS; link++) begin
        error_pulse[link] = ($urandom_range(99, 0) < percent[link]);
        if (model_up[link] && error_pulse[link] && threshold != 0 && count[link] + 1 >= threshold) begin
          model_up[link] = 1'b0;
          faults++;
        end
        if (!model_up[link] || window_left == 0) count[link] = 0;
        else if (error_pulse[link]) count[link]++;
      end
    end
    @(negedge clk);
    @(negedge clk);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (down_events[link] != int'(!model_up[link]))
        fail($sformatf("link %0d reported %0d downs", link, down_events[link]));
      if (!model_up[link] && !flush_seen[link]) fail($sformatf("link %0d out but not flushed", link));
    end
    $display("[tb_hlt] error rate window %0d threshold %0d: %0d links taken out", window, threshold, faults);
    if (threshold != 0 && faults == 0) fail("no link reached the threshold");

    // Return after a fresh reach cell and a clean hold
    for (int link = 0; link < NUM_LINKS; link++) send_reach(link, '1);
    repeat (100 + REMOVAL_CYCLES + 2) @(negedge clk);
    if (usable_seen != '1) fail("links did not return after the hold");
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (up_events[link] != int'(!model_up[link])) fail($sformatf("link %0d up events %0d", link, up_events[link]));
    end
    finish_test($sformatf("error_rate_%0d_in_%0d", threshold, window));
  endtask

  // Merge keeps each link's order and serves links in turn
  task automatic test_merge(int ready_percent, int pause_expiry);
    reset_all();
    cfg.lnk_pause_expiry = 16'(pause_expiry);
    pause_percent = 3;
    offer_percent = 70;
    grant_ready_percent = ready_percent;
    status_ready_percent = ready_percent;
    for (int link = 0; link < NUM_LINKS; link++) offer_budget[link] = 300;
    for (int i = 0; i < 40000; i++) begin
      int left;
      @(negedge clk);
      left = 0;
      for (int link = 0; link < NUM_LINKS; link++)
      left += offer_budget[link] + int'(offer_valid[link]);
      if (left == 0) break;
    end
    repeat (20) @(negedge clk);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (expect_grant[link].size() != 0 || expect_status[link].size() != 0) begin
        fail($sformatf("link %0d messages not merged", link));
      end
    end
    if (others_counted != others_sent)
      fail($sformatf("%0d other messages, %0d counted", others_sent, others_counted));
    if (grants_seen + statuses_seen + others_sent != 16 * 300) fail("message count");
    if (pauses_sent == 0 || (pause_expiry != 0 && stopped_cycles == 0)) fail("multicast pause not exercised");
    if (ready_percent == 100 && max_wait > 2 * NUM_LINKS)
      fail($sformatf("a link waited %0d cycles", max_wait));
    $display("[tb_hlt] merge: %0d grants, %0d flow status, %0d pauses, %0d dropped, longest wait %0d cycles",
             grants_seen, statuses_seen, pauses_sent, others_counted, max_wait);
    finish_test($sformatf("merge_ready_%0d_pause_%0d", ready_percent, pause_expiry));
  endtask

  // Watch the pause source for a number of cycles, returning the cycles of its sends
  task automatic watch_pause(int cycles, logic [NUM_CLASSES-1:0] expected_classes, output longint sends[$]);
    sends.delete();
    repeat (cycles) begin
      @(posedge clk);
      #0.1;
      if (pause_send) begin
        sends.push_back(cycle);
        if (pause_classes != expected_classes)
          fail($sformatf("pause names classes %b, expected %b", pause_classes, expected_classes));
      end
    end
  endtask

  // Pause at once for a newly congested lossless class, then every refresh interval, never otherwise
  task automatic test_pause_source(int refresh);
    longint sends[$];
    longint rise_cycle;
    int     expected_sends;
    reset_all();
    cfg.lossless = 8'h06;
    cfg.lnk_pause_refresh = 16'(refresh);

    // Nothing congested
    watch_pause(1000, '0, sends);
    if (sends.size() != 0) fail($sformatf("%0d pauses with nothing congested", sends.size()));

    // A lossy class alone
    @(negedge clk);
    congested = 8'h01;
    watch_pause(1000, '0, sends);
    if (sends.size() != 0) fail($sformatf("%0d pauses for a lossy class", sends.size()));

    // Class 1 for 350 cycles, the lossy class still set
    @(negedge clk);
    congested = 8'h03;
    rise_cycle = cycle;
    watch_pause(350, 8'h02, sends);
    expected_sends = (349 / refresh) + 1;
    if (sends.size() != expected_sends)
      fail($sformatf("%0d pauses in 350 cycles, expected %0d", sends.size(), expected_sends));
    if (sends.size() != 0 && sends[0] != rise_cycle + 1)
      fail($sformatf("first pause %0d cycles after the rise, expected 1", sends[0] - rise_cycle));
    for (int index = 1; index < sends.size(); index++) begin
      if (sends[index] - sends[index-1] != refresh)
        fail($sformatf("pauses %0d cycles apart, expected %0d", sends[index] - sends[index-1], refresh));
    end

    // A second class joins and is sent at once with both
    @(negedge clk);
    congested = 8'h07;
    watch_pause(2, 8'h06, sends);
    if (sends.size() != 1) fail("no pause at once for the newly congested class");

    // Congestion ends
    @(negedge clk);
    congested = 8'h01;
    watch_pause(1000, '0, sends);
    if (sends.size() != 0) fail($sformatf("%0d pauses after congestion ended", sends.size()));
    finish_test($sformatf("pause_source_refresh_%0d", refresh));
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    tests_passed = 0;
    tests_failed = 0;
    $display("[tb_hlt] health monitor and message merge unit test");
    test_bring_up();
    test_lock_loss();
    test_hold_errors();
    test_software_removal();
    test_multicast_mask();
    test_reach_timeout();
    test_reach_aging();
    test_error_rate(1000, 5, 6000);
    test_error_rate(1, 1, 300);
    test_error_rate(300, 40, 3000);
    test_error_rate(200, 0, 2000);
    test_merge(100, 40);
    test_merge(30, 300);
    test_merge(60, 0);
    test_merge(100, 1);
    test_pause_source(100);
    test_pause_source(37);
    test_one_edge_reset();
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule

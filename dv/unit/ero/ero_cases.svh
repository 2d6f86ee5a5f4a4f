// Directed and random cases of the reorder testbench

// Pick start numbers and send one cell per source so every context is synchronized
task automatic prime(traffic_t traffic, int timeout);
  for (int index = 0; index < traffic.sources; index++) begin
    int source = traffic.first_source + index;
    start_seq[source] = traffic.random_start ? $urandom_range(65535) : traffic.start_seq;
    schedule(index, source, start_seq[source] - 1, start_seq[source] - 1, 0, 1);
  end
  run_traffic(timeout, 100, 0);
endtask

// Run one random phase
task automatic random_phase(string name, traffic_t traffic, int timeout);
  $display("CASE %s", name);
  restart(timeout);
  prime(traffic, timeout);
  build_traffic(traffic, timeout);
  run_traffic(timeout, traffic.ready_percent, traffic.hold_percent);
  finish(name);
endtask

function automatic traffic_t quiet_traffic(int source, int cells, int start);
  traffic_t traffic;
  traffic.sources = 1;
  traffic.first_source = source;
  traffic.cells = cells;
  traffic.max_packet_cells = 4;
  traffic.skew = 0;
  traffic.loss_percent = 0;
  traffic.duplicate_percent = 0;
  traffic.late_percent = 0;
  traffic.multicast_percent = 0;
  traffic.multicast_packet_percent = 0;
  traffic.start_seq = start;
  traffic.random_start = 0;
  traffic.ready_percent = 100;
  traffic.hold_percent = 0;
  return traffic;
endfunction

task automatic expect_equal(string what, int seen, int expected);
  if (seen != expected) error($sformatf("%s is %0d, expected %0d", what, seen, expected));
endtask

// Run every case, or the one named by +case=NAME
function automatic bit selected(string name);
  string wanted;
  if (!$value$plusargs("case=%s", wanted)) return 1;
  return wanted == name;
endfunction

task automatic run_cases();
  traffic_t traffic;
  real rate;
  int earlier;

  // In-order stream from one source leaves one cell per cycle
  if (selected("stream_in_order")) begin
    $display("CASE stream_in_order");
    restart(200);
    traffic = quiet_traffic(3, 4000, 101);
    prime(traffic, 200);
    build_traffic(traffic, 200);
    releases_seen = 0;
    run_traffic(200, 100, 0);
    rate = real'(releases_seen) / real'(last_release - first_release + 1);
    $display("  release rate %0.3f cells per cycle", rate);
    if (rate < 0.95) error($sformatf("release rate %0.3f below 0.95", rate));
    expect_equal("late cells", late_seen, 0);
    expect_equal("packet drops", dropped_seen, 0);
    finish("stream_in_order");
  end

  // Many in-order streams interleaved also leave one cell per cycle
  if (selected("streams_interleaved")) begin
    $display("CASE streams_interleaved");
    restart(200);
    traffic = quiet_traffic(0, 6000, 500);
    traffic.sources = 128;
    prime(traffic, 200);
    build_traffic(traffic, 200);
    releases_seen = 0;
    run_traffic(200, 100, 0);
    rate = real'(releases_seen) / real'(last_release - first_release + 1);
    $display("  release rate %0.3f cells per cycle", rate);
    if (rate < 0.95) error($sformatf("release rate %0.3f below 0.95", rate));
    expect_equal("late cells", late_seen, 0);
    finish("streams_interleaved");
  end

  // A lost cell is skipped after the timeout and costs only its packet
  if (selected("gap_timeout_and_late")) begin
    $display("CASE gap_timeout_and_late");
    restart(200);
    traffic = quiet_traffic(5, 0, 10);
    prime(traffic, 200);
    earlier = skip_seen[5];
    schedule(0, 5, 10, 10, 0, 0);
    schedule(1, 5, 11, 10, 1, 0);
    schedule(2, 5, 13, 10, 3, 1);
    schedule(3, 5, 14, 14, 0, 1);
    run_traffic(200, 100, 0);
    expect_equal("skips", skip_seen[5] - earlier, 1);
    expect_equal("packet drops", dropped_seen, 1);
    expect_equal("packets", packets_seen, 2);
    schedule(0, 5, 12, 10, 2, 0);
    run_traffic(200, 100, 0);
    expect_equal("late cells", late_seen, 1);
    finish("gap_timeout_and_late");
  end

  // A duplicate of a waiting cell is dropped
  if (selected("duplicate_waiting")) begin
    $display("CASE duplicate_waiting");
    restart(200);
    traffic = quiet_traffic(6, 0, 100);
    prime(traffic, 200);
    schedule(0, 6, 101, 101, 0, 1);
    schedule(10, 6, 101, 101, 0, 1);
    schedule(20, 6, 100, 100, 0, 1);
    run_traffic(200, 100, 0);
    expect_equal("late cells", late_seen, 1);
    expect_equal("packets", packets_seen, 3);
    finish("duplicate_waiting");
  end

  // A rebased context still takes a lower cell from a slower plane first
  if (selected("rebase_slower_plane")) begin
    $display("CASE rebase_slower_plane");
    restart(200);
    schedule(0, 7, 1000, 1000, 0, 1);
    for (int seq = 995; seq < 1000; seq++) schedule(50 + seq - 995, 7, seq, seq, 0, 1);
    run_traffic(200, 100, 0);
    expect_equal("late cells", late_seen, 0);
    expect_equal("packets", packets_seen, 6);
    finish("rebase_slower_plane");
  end

  // Two lost cells never splice two packets
  if (selected("no_splice")) begin
    $display("CASE no_splice");
    restart(200);
    traffic = quiet_traffic(8, 0, 20);
    prime(traffic, 200);
    schedule(0, 8, 20, 20, 0, 0);
    schedule(1, 8, 23, 22, 1, 1);
    schedule(2, 8, 24, 24, 0, 1);
    run_traffic(200, 100, 0);
    expect_equal("packets", packets_seen, 2);
    expect_equal("packet drops", dropped_seen, 1);
    finish("no_splice");
  end

  // The timeout stands still while the timer is held
  if (selected("timer_hold")) begin
    $display("CASE timer_hold");
    restart(200);
    traffic = quiet_traffic(9, 0, 50);
    prime(traffic, 200);
    earlier = releases_seen;
    schedule(0, 9, 51, 51, 0, 1);
    hold_left = 700;
    traffic_on = 1;
    phase_cycle = 0;
    repeat (600) @(posedge clk);
    expect_equal("releases during hold", releases_seen - earlier, 0);
    run_traffic(200, 100, 0);
    expect_equal("releases", releases_seen - earlier, 1);
    finish("timer_hold");
  end

  // A timeout that expires in the arrival cycle of the missing cell makes it late, one cycle
  // earlier it is stored, and a timer stop moves the boundary by exactly its length
  if (selected("timeout_boundary")) begin
    $display("CASE timeout_boundary");
    restart(100);
    traffic = quiet_traffic(50, 0, 600);
    traffic.sources = 9;
    prime(traffic, 100);
    for (int index = 0; index < 5; index++) begin
      schedule(200 * index, 50 + index, 601, 601, 0, 1);
      schedule(200 * index + 100 + index - 2, 50 + index, 600, 600, 0, 1);
    end
    run_traffic(100, 100, 0);
    for (int index = 0; index < 5; index++) begin
      longint gap = handshake_cycle[(50 + index) * 65536 + 600] - handshake_cycle[(50 + index) * 65536 + 601];
      $display("  arrival %0d cycles after its successor", gap);
    end
    expect_equal("late cells without a stop", late_seen, 3);
    $display("  %0d late cells arrived in the cycle of their skip", bypassed);
    if (bypassed == 0) error("no arrival met the skip of its number in one cycle");
    for (int index = 5; index < 9; index++) begin
      int late_before = late_seen;
      held_cycles = 0;
      schedule(0, 50 + index, 601, 601, 0, 1);
      traffic_on = 1;
      phase_cycle = 0;
      repeat (20) @(posedge clk);
      hold_left = 7;
      schedule(100 + index - 5 + 5 - 20, 50 + index, 600, 600, 0, 1);
      run_traffic(100, 100, 0);
      begin
        longint gap = handshake_cycle[(50 + index) * 65536 + 600] - handshake_cycle[(50 + index) * 65536 + 601];
        $display("  stop of %0d cycles, arrival %0d cycles after its successor", held_cycles, gap);
        expect_equal("late cells with a stop", late_seen - late_before, (gap >= 100 + held_cycles) ? 1 : 0);
      end
    end
    finish("timeout_boundary");
  end

  // A cell whose number is skipped in its own arrival cycle is late
  if (selected("skip_race")) begin
    $display("CASE skip_race");
    restart(200);
    traffic = quiet_traffic(20, 0, 1000);
    traffic.sources = 48;
    prime(traffic, 200);
    for (int index = 0; index < 48; index++) begin
      schedule(index, 20 + index, 1005, 1005, 0, 1);
      schedule(2 * index + 188, 20 + index, 1000, 1000, 0, 1);
    end
    run_traffic(200, 100, 0);
    $display("  %0d of 48 raced cells were late, %0d of them in the cycle of their skip", late_seen, bypassed);
    if (late_seen == 0 || late_seen == 48) error("the arrivals did not straddle the skips");
    expect_equal("packets", packets_seen, 48 + 48 + 48 - late_seen);
    finish("skip_race");
  end

  // An overrun releases the cells below its target at once and moves the window
  if (selected("window_overrun")) begin
    $display("CASE window_overrun");
    restart(200);
    traffic = quiet_traffic(11, 0, 200);
    prime(traffic, 200);
    earlier = skip_seen[11];
    releases_seen = 0;
    schedule(0, 11, 210, 210, 0, 1);
    schedule(10, 11, 1300, 1300, 0, 1);
    traffic_on = 1;
    phase_cycle = 0;
    repeat (80) @(posedge clk);
    expect_equal("releases before the timeout", releases_seen, 1);
    run_traffic(200, 100, 0);
    expect_equal("overruns", overrun_seen, 1);
    expect_equal("late cells", late_seen, 0);
    expect_equal("skips", skip_seen[11] - earlier, 1099);
    expect_equal("releases", releases_seen, 2);
    finish("window_overrun");
  end

  // A source that sends more than a window within the skew loses its straggler to a slide
  if (selected("slide_passes_straggler")) begin
    $display("CASE slide_passes_straggler");
    restart(3000);
    traffic = quiet_traffic(13, 0, 300);
    prime(traffic, 3000);
    earlier = skip_seen[13];
    for (int seq = 301; seq <= 1330; seq++) schedule(seq - 301, 13, seq, seq, 0, 1);
    schedule(1100, 13, 300, 300, 0, 1);
    run_traffic(3000, 100, 0);
    expect_equal("late cells", late_seen, 1);
    expect_equal("overruns", overrun_seen, 2);
    expect_equal("skips", skip_seen[13] - earlier, 1);
    finish("slide_passes_straggler");
  end

  // An overrun that meets a context in its head search slides the window at once
  if (selected("overrun_during_search")) begin
    $display("CASE overrun_during_search");
    restart(200);
    traffic = quiet_traffic(40, 0, 400);
    traffic.sources = 8;
    prime(traffic, 200);
    for (int index = 0; index < 8; index++) begin
      for (int seq = 400; seq < 410; seq++) schedule(40 * index + seq - 400, 40 + index, seq, seq, 0, 1);
      schedule(40 * index + 10 + index, 40 + index, 1434, 1434, 0, 1);
    end
    run_traffic(200, 100, 0);
    expect_equal("late cells", late_seen, 0);
    expect_equal("overruns", overrun_seen, 8);
    finish("overrun_during_search");
  end

  // An overrun of source 32 waits for its own cell below the target while source 37, in the same
  // release group, has its head two timer cycles from its timeout when the hold stops the clock.
  // The overrun is swept over the cycles around that point, and every run must drain.
  if (selected("overrun_beside_timer")) begin
    $display("CASE overrun_beside_timer");
    for (int lead = -4; lead <= 3; lead++) begin
      restart(200);

      // Synchronize 37 before 32, so that the group pointer stands past 32
      schedule(0, 37, 99, 99, 0, 1);
      schedule(5, 32, 99, 99, 0, 1);
      run_traffic(200, 100, 0);

      // Leave a gap in both sources, then overrun 32
      schedule(0, 37, 101, 101, 0, 1);
      schedule(10, 32, 101, 101, 0, 1);
      schedule(197 + lead, 32, 1125, 1125, 0, 1);
      run_traffic(200, 100, 0, 20000);
      $display("  overrun %0d cycles after the gap of source 37: input held for %0d cycles",
               197 + lead, longest_hold);
      expect_equal("overruns", overrun_seen, 1);
      expect_equal("late cells", late_seen, 0);
      expect_equal("packets", packets_seen, 5);
      if (lead != 3) check_totals();
    end
    finish("overrun_beside_timer");
  end

  // As above, with the heads of sources 5 and 20, in two other release groups, stamped under one
  // timer hold so that both are one timer cycle from their timeout when the overrun stops the
  // clock. Both groups come before that of source 32, and their heads are chosen in turn but
  // cannot leave.
  if (selected("overrun_beside_due_heads")) begin
    $display("CASE overrun_beside_due_heads");
    for (int lead = -8; lead <= 7; lead++) begin
      restart(200);

      // Synchronize 32 last, so that the group order starts after its group
      schedule(0, 5, 99, 99, 0, 1);
      schedule(1, 20, 99, 99, 0, 1);
      schedule(5, 32, 99, 99, 0, 1);
      run_traffic(200, 100, 0);

      schedule(2, 5, 101, 101, 0, 1);
      schedule(3, 20, 101, 101, 0, 1);
      schedule(40, 32, 101, 101, 0, 1);
      schedule(220 + lead, 32, 1125, 1125, 0, 1);
      hold_left = 20;
      run_traffic(200, 100, 0, 20000);
      $display("  overrun %0d cycles into the phase: input held for %0d cycles", 220 + lead,
               longest_hold);
      expect_equal("overruns", overrun_seen, 1);
      expect_equal("late cells", late_seen, 0);
      expect_equal("packets", packets_seen, 7);
      if (lead != 7) check_totals();
    end
    finish("overrun_beside_due_heads");
  end

  // Cells after a rebase slide the window, and a lower cell still in a slower plane leaves first
  if (selected("rebase_then_lower")) begin
    $display("CASE rebase_then_lower");
    restart(200);
    schedule(0, 15, 2000, 2000, 0, 1);
    for (int seq = 2001; seq <= 2005; seq++) schedule(seq - 2000, 15, seq, seq, 0, 1);
    schedule(20, 15, 1998, 1998, 0, 1);
    run_traffic(200, 100, 0);
    $display("  %0d input cycles refused during the slides", stalls);
    expect_equal("overruns", overrun_seen, 5);
    expect_equal("late cells", late_seen, 0);
    expect_equal("packets", packets_seen, 7);
    finish("rebase_then_lower");
  end

  // A rebased context takes a stream behind its first cell by overruns
  if (selected("rebase_stream")) begin
    $display("CASE rebase_stream");
    restart(300);
    traffic = quiet_traffic(12, 3000, 5000);
    start_seq[12] = 5000;
    build_traffic(traffic, 300);
    run_traffic(300, 100, 0);
    expect_equal("late cells", late_seen, 0);
    expect_equal("packet drops", dropped_seen, 0);
    finish("rebase_stream");
  end

  // Sequence wrap at the largest skew the window takes
  if (selected("wrap_max_skew")) begin
    $display("CASE wrap_max_skew");
    restart(1000);
    traffic = quiet_traffic(10, 6000, 63000);
    traffic.skew = 900;
    prime(traffic, 1000);
    build_traffic(traffic, 1000);
    run_traffic(1000, 100, 0);
    expect_equal("late cells", late_seen, 0);
    expect_equal("overruns", overrun_seen, 0);
    expect_equal("packet drops", dropped_seen, 0);
    finish("wrap_max_skew");
  end

  // Reordered arrivals at full rate leave at full rate
  if (selected("reorder_full_rate")) begin
    $display("CASE reorder_full_rate");
    restart(400);
    traffic = quiet_traffic(0, 60000, 0);
    traffic.sources = 128;
    traffic.max_packet_cells = 6;
    traffic.skew = 300;
    traffic.random_start = 1;
    prime(traffic, 400);
    build_traffic(traffic, 400);
    releases_seen = 0;
    run_traffic(400, 100, 0);
    rate = real'(releases_seen) / real'(last_release - first_release + 1);
    $display("  release rate %0.3f cells per cycle", rate);
    if (rate < 0.95) error($sformatf("release rate %0.3f below 0.95", rate));
    expect_equal("late cells", late_seen, 0);
    expect_equal("packet drops", dropped_seen, 0);
    finish("reorder_full_rate");
  end

  // A stream at full rate puts its arrival and its release on one bitmap word in most cycles
  if (selected("arrival_release_one_word")) begin
    $display("CASE arrival_release_one_word");
    restart(200);
    traffic = quiet_traffic(21, 8000, 3000);
    prime(traffic, 200);
    build_traffic(traffic, 200);
    releases_seen = 0;
    same_word_cycles = 0;
    both_write_cycles = 0;
    run_traffic(200, 100, 0);
    rate = real'(releases_seen) / real'(last_release - first_release + 1);
    $display("  release rate %0.3f cells per cycle, %0d cycles with both bitmap writes, %0d on one word",
             rate, both_write_cycles, same_word_cycles);
    if (rate < 0.95) error($sformatf("release rate %0.3f below 0.95", rate));
    if (same_word_cycles < releases_seen * 9 / 10)
      error($sformatf("only %0d of %0d releases met an arrival on their word", same_word_cycles,
                      releases_seen));
    expect_equal("late cells", late_seen, 0);
    finish("arrival_release_one_word");
  end

  // A partial packet without progress is dropped after the reassembly timeout, and only it
  if (selected("reassembly_timeout")) begin
    $display("CASE reassembly_timeout");
    restart(200);
    traffic = quiet_traffic(30, 0, 100);
    traffic.sources = 3;
    prime(traffic, 200);
    cfg.ero_reassembly_timeout = 20'd2000;
    schedule(0, 30, 100, 100, 0, 0, 1, 2);
    schedule(1, 30, 101, 100, 1, 0, 1, 2);
    schedule(2, 32, 100, 100, 0, 0, 3, 4);
    schedule(3, 32, 101, 100, 1, 1, 3, 4);
    schedule(4, 31, 100, 100, 0, 0, 2, 5);
    schedule(1504, 31, 101, 100, 1, 0, 2, 5);
    schedule(3004, 31, 102, 100, 2, 1, 2, 5);
    run_traffic(200, 100, 0);
    expect_equal("timed-out packets", model.reassembly_timeouts, 1);
    expect_equal("packet drops", dropped_seen, 1);

    // Free the late rest of the dropped packet without a second count
    schedule(0, 30, 102, 100, 2, 1, 1, 2);
    schedule(1, 30, 103, 103, 0, 1, 1, 2);
    run_traffic(200, 100, 0);
    expect_equal("packet drops", dropped_seen, 1);
    expect_equal("packets", packets_seen, 6);
    finish("reassembly_timeout");
  end

  // A hold longer than the stop limit lets the clock run again, so the cell behind a gap leaves
  // and its missing predecessor is late. A later, shorter hold stops the clock throughout.
  if (selected("timer_stop_bound")) begin
    longint arrival;
    longint release_at;
    $display("CASE timer_stop_bound");
    restart(200);
    cfg.ero_stop_limit = 16'd100;
    traffic = quiet_traffic(60, 0, 300);
    prime(traffic, 200);
    earlier = releases_seen;
    hold_left = 1000;
    schedule(0, 60, 301, 301, 0, 1);
    traffic_on = 1;
    phase_cycle = 0;
    repeat (900) @(posedge clk);
    arrival = handshake_cycle[60 * 65536 + 301];
    release_at = last_release;
    $display("  released %0d cycles after arrival under a hold of 1000 cycles", release_at - arrival);
    expect_equal("releases during the hold", releases_seen - earlier, 1);
    if (release_at - arrival < 300 || release_at - arrival > 310)
      error($sformatf("release %0d cycles after arrival, expected 300 to 310", release_at - arrival));
    run_traffic(200, 100, 0);
    schedule(0, 60, 300, 300, 0, 1);
    run_traffic(200, 100, 0);
    expect_equal("late cells", late_seen, 1);

    // Hold for less than the limit
    repeat (20) @(posedge clk);
    earlier = releases_seen;
    hold_left = 80;
    schedule(0, 60, 303, 303, 0, 1);
    traffic_on = 1;
    phase_cycle = 0;
    repeat (400) @(posedge clk);
    arrival = handshake_cycle[60 * 65536 + 303];
    $display("  released %0d cycles after arrival under a hold of 80 cycles", last_release - arrival);
    expect_equal("releases after the short hold", releases_seen - earlier, 1);
    if (last_release - arrival < 280 || last_release - arrival > 290)
      error($sformatf("release %0d cycles after arrival, expected 280 to 290", last_release - arrival));
    run_traffic(200, 100, 0);
    expect_equal("late cells", late_seen, 1);
    finish("timer_stop_bound");
  end

  // Multicast cells wait the skew timeout behind the numbers that went to other adapters, the
  // gaps are not reported as skipped, and reassembly keys multicast by source and class only
  if (selected("multicast_waits_timeout")) begin
    $display("CASE multicast_waits_timeout");
    restart(300);
    traffic = quiet_traffic(71, 0, 40);
    prime(traffic, 300);
    earlier = skip_seen[71];
    schedule(0, 71, 100, 100, 0, 0, 1, 3, 1);
    schedule(1, 71, 40, 40, 0, 0, 2, 3);
    schedule(2, 71, 101, 100, 1, 1, 5, 3, 1);
    schedule(3, 71, 41, 40, 1, 1, 2, 3);
    schedule(4, 71, 104, 104, 0, 1, 0, 3, 1);
    schedule(5, 71, 110, 110, 0, 1, 0, 3, 1);
    releases_seen = 0;
    run_traffic(300, 100, 0);
    expect_equal("late cells", late_seen, 0);
    expect_equal("packet drops", dropped_seen, 0);
    expect_equal("packets", packets_seen, 1 + 4);
    expect_equal("unicast skips", skip_seen[71] - earlier, 0);
    finish("multicast_waits_timeout");
  end

  // After 16,384 quiet cycles a multicast context rebases, so a first cell far ahead is
  // stored, and its predecessor from a slower plane 800 cycles later is not late
  if (selected("multicast_idle_rebase")) begin
    $display("CASE multicast_idle_rebase");
    restart(1000);
    schedule(0, 70, 500, 500, 0, 1, 0, 2, 1);
    run_traffic(1000, 100, 0);
    repeat (IDLE_REBASE) @(posedge clk);
    schedule(0, 70, 36501, 36501, 0, 0, 0, 2, 1);
    schedule(800, 70, 36500, 36500, 0, 1, 0, 2, 1);
    schedule(1, 70, 36502, 36501, 1, 1, 0, 2, 1);
    run_traffic(1000, 100, 0);
    expect_equal("idle rebases", model.idle_rebases, 1);
    expect_equal("late cells", late_seen, 0);
    expect_equal("packet drops", dropped_seen, 0);
    expect_equal("packets", packets_seen, 3);
    finish("multicast_idle_rebase");
  end

  // A multicast context quiet for less than the idle time keeps its base
  if (selected("multicast_short_idle")) begin
    $display("CASE multicast_short_idle");
    restart(300);
    schedule(0, 72, 500, 500, 0, 1, 0, 1, 1);
    run_traffic(300, 100, 0);
    repeat (IDLE_REBASE - 2000) @(posedge clk);
    schedule(0, 72, 36500, 36500, 0, 1, 0, 1, 1);
    schedule(1, 72, 501, 501, 0, 1, 0, 1, 1);
    run_traffic(300, 100, 0);
    expect_equal("idle rebases", model.idle_rebases, 0);
    expect_equal("late cells", late_seen, 1);
    expect_equal("packets", packets_seen, 2);
    finish("multicast_short_idle");
  end

  // Random arrivals across many sources
  traffic = quiet_traffic(0, 0, 0);
  traffic.sources = 128;
  traffic.first_source = 0;
  traffic.cells = 40000;
  traffic.max_packet_cells = 6;
  traffic.skew = 300;
  traffic.loss_percent = 1;
  traffic.duplicate_percent = 1;
  traffic.late_percent = 1;
  traffic.multicast_percent = 0;
  traffic.random_start = 1;
  traffic.ready_percent = 90;
  traffic.hold_percent = 0;
  if (selected("random_many_sources")) random_phase("random_many_sources", traffic, 400);

  traffic.sources = 16;
  traffic.skew = 600;
  traffic.loss_percent = 3;
  traffic.ready_percent = 60;
  traffic.hold_percent = 2;
  if (selected("random_backpressure_hold")) random_phase("random_backpressure_hold", traffic, 700);

  traffic.sources = 4;
  traffic.cells = 30000;
  traffic.skew = 200;
  traffic.loss_percent = 5;
  traffic.duplicate_percent = 3;
  traffic.late_percent = 3;
  traffic.multicast_percent = 1;
  traffic.max_packet_cells = 12;
  traffic.ready_percent = 95;
  traffic.hold_percent = 0;
  if (selected("random_lossy_few_sources")) random_phase("random_lossy_few_sources", traffic, 250);

  // Hold the packet output back in most cycles, so that packets pile up and the cell input
  // must stall before they overrun their queue
  traffic = quiet_traffic(0, 0, 0);
  traffic.sources = 16;
  traffic.cells = 600;
  traffic.max_packet_cells = 1;
  traffic.random_start = 1;
  traffic.ready_percent = 30;
  if (selected("slow_packet_output")) random_phase("slow_packet_output", traffic, 400);

  // Skew beyond the window forces slides, holds and stragglers
  traffic = quiet_traffic(0, 0, 0);
  traffic.sources = 2;
  traffic.cells = 12000;
  traffic.max_packet_cells = 4;
  traffic.skew = 1500;
  traffic.loss_percent = 2;
  traffic.duplicate_percent = 1;
  traffic.random_start = 1;
  traffic.ready_percent = 80;
  traffic.hold_percent = 1;
  if (selected("random_overruns")) random_phase("random_overruns", traffic, 2000);

  // Lossless multicast packets are reported once each when they finish or drop, two in one
  // cycle where a cell closes a partial packet and its own, and lossy or unicast never
  if (selected("mc_done_reports")) begin
    $display("CASE mc_done_reports");
    restart(200);
    cfg.mc_permit_enable = 1'b1;
    cfg.lossless = 8'h0f;
    cfg.ero_reassembly_timeout = 20'd2000;
    model.report_done = 1;
    model.lossless_classes = 8'h0f;
    traffic = quiet_traffic(42, 0, 500);
    prime(traffic, 200);

    // Whole, lost middle, closed by a one-cell packet, broken by the next packet, lost first
    schedule(0, 40, 100, 100, 0, 0, 0, 2, 1);
    schedule(1, 40, 101, 100, 1, 0, 0, 2, 1);
    schedule(2, 40, 102, 100, 2, 1, 0, 2, 1);
    schedule(3, 40, 103, 103, 0, 0, 0, 2, 1);
    schedule(4, 40, 105, 103, 2, 1, 0, 2, 1);
    schedule(5, 40, 106, 106, 0, 0, 0, 2, 1);
    schedule(6, 40, 107, 107, 0, 1, 0, 2, 1);
    schedule(7, 40, 108, 108, 0, 0, 0, 2, 1);
    schedule(8, 40, 111, 110, 1, 0, 0, 2, 1);
    schedule(9, 40, 112, 110, 2, 1, 0, 2, 1);
    schedule(10, 40, 114, 113, 1, 0, 0, 2, 1);
    schedule(11, 40, 115, 113, 2, 1, 0, 2, 1);

    // A lossy multicast packet and a unicast packet report nothing
    schedule(12, 41, 200, 200, 0, 0, 0, 5, 1);
    schedule(13, 41, 201, 200, 1, 1, 0, 5, 1);
    schedule(14, 42, 500, 500, 0, 0, 1, 1);
    schedule(15, 42, 501, 500, 1, 1, 1, 1);

    // A partial packet that times out
    schedule(16, 43, 300, 300, 0, 0, 0, 3, 1);
    run_traffic(200, 100, 0);
    repeat (2000 + REASSEMBLY_SWEEP + 100) @(posedge clk);
    expect_equal("timed-out packets", model.reassembly_timeouts, 1);
    expect_equal("expected reports", model.done_total, 8);
    expect_equal("done reports", done_reports, 8);

    // Open a partial packet on 20 contexts, then close each with a one-cell packet in
    // consecutive cycles, two reports a cycle
    for (int index = 0; index < 20; index++) schedule(index, 80 + index, 1000, 1000, 0, 0, 0, 1, 1);
    run_traffic(200, 100, 0);
    done_peak = 0;
    for (int index = 0; index < 20; index++) schedule(index, 80 + index, 1001, 1001, 0, 1, 0, 1, 1);
    run_traffic(200, 100, 0);
    $display("  done queue peak %0d reports", done_peak);
    if (done_peak < 6) error("the one-cell packets did not fill the done queue");
    expect_equal("expected reports", model.done_total, 48);
    expect_equal("done reports", done_reports, 48);
    finish("mc_done_reports");
  end

  // Random lossless and lossy multicast packets with loss, duplicates, stragglers and
  // backpressure, each lossless one reported exactly once
  if (selected("random_mc_done")) begin
    $display("CASE random_mc_done");
    restart(300);
    cfg.mc_permit_enable = 1'b1;
    cfg.lossless = 8'h3c;
    model.report_done = 1;
    model.lossless_classes = 8'h3c;
    traffic = quiet_traffic(0, 0, 0);
    traffic.sources = 16;
    traffic.cells = 20000;
    traffic.max_packet_cells = 6;
    traffic.skew = 300;
    traffic.loss_percent = 3;
    traffic.duplicate_percent = 1;
    traffic.late_percent = 1;
    traffic.multicast_packet_percent = 60;
    traffic.random_start = 1;
    prime(traffic, 300);
    build_traffic(traffic, 300);
    run_traffic(300, 60, 1);
    finish("random_mc_done");
  end

  // A restarted peer loses its waiting cells and partial packets, and its next cells rebase
  if (selected("peer_restart")) begin
    $display("CASE peer_restart");
    restart(3000);
    traffic = quiet_traffic(8, 3000, 0);
    traffic.sources = 12;
    traffic.skew = 100;
    traffic.loss_percent = 2;
    traffic.random_start = 1;
    start_seq[7] = 100;
    schedule(0, 7, 99, 99, 0, 1);
    prime(traffic, 3000);
    build_traffic(traffic, 3000);

    // A whole packet, a packet that lost its middle cell and a lone multicast cell
    schedule(10, 7, 100, 100, 0, 0);
    schedule(11, 7, 101, 100, 1, 0);
    schedule(12, 7, 102, 100, 2, 1);
    schedule(13, 7, 103, 103, 0, 0);
    schedule(15, 7, 105, 103, 2, 1);
    schedule(20, 7, 500, 500, 0, 0, 0, 3, 1);

    // Cells behind a gap that meet the restart, some stored and flushed, the rest dropped as late
    for (int index = 0; index < 40; index++) begin
      schedule(index < 20 ? 500 + 4 * index : 590 + index, 7, 110 + index, 110 + index, 0, 1, 1, 1);
    end

    // The restarted peer numbers from zero again
    schedule(2500, 7, 0, 0, 0, 0, 2, 5);
    schedule(2501, 7, 1, 0, 1, 1, 2, 5);

    fork
      begin
        longint requested;
        wait (traffic_on && phase_cycle >= 600);
        $display("  restart of peer 7 requested at phase cycle %0d", phase_cycle);
        @(negedge clk);
        peer_reset_if.request = 1'b1;
        peer_reset_if.adapter = ADAPTER_W'(7);
        requested = cycle;
        while (!peer_reset_if.done && cycle - requested < 20000) @(negedge clk);
        if (!peer_reset_if.done) error("restart of peer 7 never reported done");
        else $display("  restart of peer 7 done after %0d cycles", cycle - requested);

        // Drop the request in the cycle after done, as the handshake unit does
        @(negedge clk);
        peer_reset_if.request = 1'b0;
      end
    join_none
    run_traffic(3000, 100, 0);
    expect_equal("restart done pulses", restarts_done, 1);
    if (late_seen == 0 || late_seen >= 40)
      error($sformatf("%0d cells of the peer dropped during the restart, expected some but not all", late_seen));
    finish("peer_restart");
  end

  // A packet whose last cell is released in the cycles just before a peer restart begins is
  // reassembled and delivered, and every slot of the peer is handed on exactly once
  if (selected("restart_after_release")) begin
    $display("CASE restart_after_release");
    restart(200);
    traffic = quiet_traffic(20, 0, 300);
    traffic.sources = 5;
    prime(traffic, 200);
    for (int offset = 0; offset < 5; offset++) begin
      int peer = 20 + offset;
      int packets_before = packets_seen;
      longint requested;
      schedule(0, peer, 300, 300, 0, 0, 3, 2);
      schedule(1, peer, 301, 300, 1, 1, 3, 2);
      deliveries.sort() with (item.due);
      phase_cycle = 0;
      traffic_on = 1;

      // Request the restart a set number of cycles after the release of the last cell
      requested = cycle;
      do @(negedge clk);
      while (!(dut.release_valid && dut.release_context == 8'(peer) && dut.release_seq == 16'd301)
             && cycle - requested < 2000);
      repeat (offset) @(negedge clk);
      peer_reset_if.request = 1'b1;
      peer_reset_if.adapter = ADAPTER_W'(peer);
      requested = cycle;
      while (!peer_reset_if.done && cycle - requested < 2000) @(negedge clk);
      if (!peer_reset_if.done) error($sformatf("restart of peer %0d never reported done", peer));
      @(negedge clk);
      peer_reset_if.request = 1'b0;
      run_traffic(200, 100, 0);
      $display("  restart %0d cycles after the last release: %0d packet delivered",
               offset, packets_seen - packets_before);
      expect_equal("packets of the peer", packets_seen - packets_before, 1);
    end
    expect_equal("restart done pulses", restarts_done, 5);
    finish("restart_after_release");
  end

  // A restart request withdrawn by the handshake time-out before the reorder is done, so its
  // done comes late with no request, and then a restart of another peer
  if (selected("restart_withdrawn")) begin
    $display("CASE restart_withdrawn");
    restart(200);
    traffic = quiet_traffic(30, 0, 400);
    traffic.sources = 2;
    prime(traffic, 200);
    for (int peer = 30; peer < 32; peer++) begin
      int packets_before = packets_seen;
      longint requested;
      schedule(0, peer, 400, 400, 0, 0, 1, 3);
      schedule(1, peer, 401, 400, 1, 1, 1, 3);
      run_traffic(200, 100, 0);
      expect_equal("packets of the peer before its restart", packets_seen - packets_before, 1);
      @(negedge clk);
      peer_reset_if.request = 1'b1;
      peer_reset_if.adapter = ADAPTER_W'(peer);
      requested = cycle;
      if (peer == 30) begin
        // Withdraw after 16 cycles, as a limit of 1 does
        repeat (16) begin
          @(negedge clk);
          if (peer_reset_if.done) error("restart done before the request was withdrawn");
        end
        peer_reset_if.request = 1'b0;
        peer_reset_if.adapter = '0;
        $display("  restart of peer %0d withdrawn after 16 cycles", peer);
      end
      while (!peer_reset_if.done && cycle - requested < 2000) @(negedge clk);
      if (!peer_reset_if.done) error($sformatf("restart of peer %0d never reported done", peer));
      else $display("  restart of peer %0d done after %0d cycles", peer, cycle - requested);
      @(negedge clk);
      peer_reset_if.request = 1'b0;
      run_traffic(200, 100, 0);
    end
    expect_equal("restart done pulses", restarts_done, 2);
    finish("restart_withdrawn");
  end

  // Reset in mid-traffic, then clean traffic
  if (selected("reset_mid_traffic")) begin
    $display("CASE reset_mid_traffic");
    restart(300);
    traffic = quiet_traffic(0, 20000, 0);
    traffic.sources = 32;
    traffic.max_packet_cells = 12;
    traffic.skew = 200;
    traffic.loss_percent = 5;
    traffic.duplicate_percent = 3;
    traffic.late_percent = 3;
    traffic.multicast_percent = 1;
    traffic.random_start = 1;
    prime(traffic, 300);
    build_traffic(traffic, 300);
    traffic_on = 1;
    phase_cycle = 0;
    repeat (5000) @(posedge clk);
    restart(300);
    prime(traffic, 300);
    build_traffic(traffic, 300);
    run_traffic(300, 90, 0);
    finish("reset_mid_traffic");
  end
endtask

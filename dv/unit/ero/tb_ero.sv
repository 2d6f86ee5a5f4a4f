// Reorder and reassembly unit testbench

`timescale 1ns / 1ps

module tb_ero;

  import bvx_pkg::*;
  import ero_reference_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int LIVENESS_CYCLES = 3000;
  localparam int REASSEMBLY_SWEEP = 9216;

  typedef struct {
    longint      due;
    model_cell_t entry_cell;
  } delivery_t;

  typedef struct {
    longint      process_cycle;
    model_cell_t entry_cell;
    int          slot;
  } pending_t;

  // Traffic settings of one phase
  typedef struct {
    int sources;
    int first_source;
    int cells;
    int max_packet_cells;
    int skew;
    int loss_percent;
    int duplicate_percent;
    int late_percent;
    int multicast_percent;
    int multicast_packet_percent;
    int start_seq;
    bit random_start;
    int ready_percent;
    int hold_percent;
  } traffic_t;

  logic        clk = 1'b0;
  logic        rst_n;
  config_t     cfg;
  logic        timer_hold;
  ero_events_t events;

  always #1 clk = ~clk;

  bvx_ecell_if cells_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_epacket_if packets_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_egress_status_if status_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_table_if #(
      .ADDR_W(SOURCE_STAT_W),
      .DATA_W(STAT_W)
  ) source_stats_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_peer_reset_if peer_reset_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_mc_done_if mc_done_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_ero dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .timer_hold(timer_hold),
      .cells(cells_if),
      .packets(packets_if),
      .status(status_if),
      .source_stats(source_stats_if),
      .peer_reset(peer_reset_if),
      .mc_done(mc_done_if),
      .events(events)
  );

  ero_reference model;
  int           passed = 0;
  int           failed = 0;
  int           errors = 0;
  longint       cycle = 0;
  longint       now = 0;
  longint       phase_cycle = 0;
  bit           traffic_on = 0;
  int           ready_percent = 100;
  int           hold_percent = 0;
  int           hold_left = 0;

  delivery_t    deliveries          [      $];
  pending_t     pending             [      $];
  model_cell_t  offer_cell;
  int           offer_slot;
  int           free_slots          [      $];
  int           slot_state          [  SLOTS];
  longint       slot_cycle          [  SLOTS];
  longint       latency_min;
  longint       latency_max;
  int           link_next           [  SLOTS];
  longint       eligible_since      [CONTEXTS];

  int           skip_seen           [SOURCES];
  int           late_seen;
  int           overrun_seen;
  int           dropped_seen;
  int           skipped_seen;
  int           packets_seen;
  int           freed_slots;
  int           releases_seen;
  int           arrivals;
  int           stalls;
  longint       first_release;
  longint       resume_cycle;
  int           bypassed;
  int           held_cycles;
  int           hold_length;
  int           longest_hold;
  longint       handshake_cycle[longint];
  longint       last_release;
  int           same_word_cycles;
  int           stop_budget;
  int           both_write_cycles;
  int           restarts_done;
  int           done_seen[longint];
  int           done_reports;
  int           done_peak;

  // Report a testbench error
  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, message);
  endfunction

  // Give a slot back to the pool
  function automatic void return_slot(int slot, string why);
    if (slot_state[slot] != 1) begin
      error($sformatf("slot %0d %s but not held by reorder", slot, why));
      return;
    end
    slot_state[slot] = 0;
    free_slots.push_back(slot);
  endfunction

  // Check a packet handed to the output queues
  function automatic void check_packet(egress_packet_t packet);
    model_packet_t expected;
    int slot;
    packets_seen++;
    if (model.expected_packets.size() == 0) begin
      error($sformatf("unexpected packet from source %0d head %0d", packet.src_adapter, packet.head
            ));
      return;
    end
    expected = model.expected_packets.pop_front();
    if (cycle - slot_cycle[packet.tail] < latency_min)
      latency_min = cycle - slot_cycle[packet.tail];
    if (cycle - slot_cycle[packet.tail] > latency_max)
      latency_max = cycle - slot_cycle[packet.tail];
    if (packet.src_adapter != expected.source || packet.dst_lane != expected.lane
        || packet.tclass != expected.tclass || packet.bytes != expected.bytes
        || packet.cells != expected.slots.size() || packet.head != expected.slots[0]
        || packet.tail != expected.slots[expected.slots.size()-1]) begin
      error($sformatf(
            "packet src %0d lane %0d class %0d bytes %0d cells %0d head %0d, expected %0d %0d %0d %0d %0d %0d",
            packet.src_adapter,
            packet.dst_lane,
            packet.tclass,
            packet.bytes,
            packet.cells,
            packet.head,
            expected.source,
            expected.lane,
            expected.tclass,
            expected.bytes,
            expected.slots.size(),
            expected.slots[0]
            ));
      return;
    end
    slot = packet.head;
    for (int index = 0; index < packet.cells; index++) begin
      if (slot != expected.slots[index])
        error($sformatf(
              "packet chain cell %0d is slot %0d, expected %0d", index, slot, expected.slots[index]
              ));
      return_slot(slot, "enqueued");
      slot = link_next[slot];
    end
  endfunction

  // Check a chain handed back to the free list
  function automatic void check_free(int head, int count);
    int slot = head;
    for (int index = 0; index < count; index++) begin
      if (!model.expected_free.exists(slot)) error($sformatf("slot %0d freed unexpectedly", slot));
      else model.expected_free.delete(slot);
      if (model.timeout_due.exists(slot)) model.timeout_due.delete(slot);
      return_slot(slot, "freed");
      freed_slots++;
      slot = link_next[slot];
    end
  endfunction

  // Follow the design cycle by cycle
  always @(posedge clk) begin
    if (rst_n && model != null) begin
      bit began_held;
      began_held = model.overrun_pending;

      // Expire partial packets on the timer clock
      if (cfg.ero_reassembly_timeout != 0) begin
        model.expire(now, int'(cfg.ero_reassembly_timeout), cycle, REASSEMBLY_SWEEP);
        begin
          int overdue[$];
          overdue.delete();
          foreach (model.timeout_due[slot]) if (model.timeout_due[slot] < cycle) overdue.push_back(slot);
          foreach (overdue[index]) begin
            error($sformatf("timed-out slot %0d not freed within a walker sweep", overdue[index]));
            model.timeout_due.delete(overdue[index]);
          end
        end
      end

      // Count arrival and release writes that meet on one bitmap word
      if (dut.arrived_write && dut.released_write) begin
        both_write_cycles++;
        if (dut.arrived_write_address == dut.released_write_address) same_word_cycles++;
      end

      // Release first, as the order of operations requires
      if (dut.release_valid) begin
        if (releases_seen == 0) first_release = cycle;
        last_release = cycle;
        releases_seen++;
        if ($test$plusargs("trace"))
          $display(
              "TRACE %0d release src %0d seq %0d phase %0d",
              cycle,
              dut.release_context,
              dut.release_seq,
              phase_cycle
          );
        if (dut.flushing[dut.release_context]) begin
          model.flush_release(int'(dut.release_context), int'(dut.release_seq));
        end else begin
          model.release_cell(int'(dut.release_context), int'(dut.release_seq), now, cycle);
        end
        eligible_since[dut.release_context] = -1;
      end

      // Mirror the reset of a restarted peer once its windows are empty
      if (dut.unsync) model.restart_source(int'(dut.flush_adapter));
      if (peer_reset_if.done) restarts_done++;

      // A held overrun enters when the design stores it, and later arrivals follow a cycle after
      if (dut.u_arrival.held && dut.u_arrival.accept) begin
        model.store_held(now, cycle);
        resume_cycle = cycle + 1;
      end

      // Arrivals reach the context three cycles after the handshake, one per cycle, so the
      // cells that a hold kept in the pipeline follow it in consecutive cycles
      if (pending.size() != 0 && pending[0].process_cycle <= cycle && !model.overrun_pending
             && cycle >= resume_cycle) begin
        if (dut.u_arrival.stage2_valid && dut.u_arrival.flushed
            && dut.u_arrival.context_id == model.context_of(pending[0].entry_cell)) begin
          model.flush_drop(pending[0].entry_cell, pending[0].slot);
        end else if (model.arrive(
                pending[0].entry_cell, pending[0].slot, now, cycle
            ) == "late" && dut.release_valid &&
                dut.release_context == model.context_of(pending[0].entry_cell)) begin
          bypassed++;
        end
        void'(pending.pop_front());
      end

      if (cells_if.valid && cells_if.ready) begin
        pending_t entry;
        entry.process_cycle = cycle + 3;
        entry.entry_cell = offer_cell;
        entry.slot = offer_slot;
        slot_cycle[offer_slot] = cycle;
        handshake_cycle[offer_cell.source * 65536 + offer_cell.seq] = cycle;
        pending.push_back(entry);
        arrivals++;
        if ($test$plusargs("trace"))
          $display(
              "TRACE %0d arrive src %0d seq %0d phase %0d",
              cycle,
              offer_cell.source,
              offer_cell.seq,
              phase_cycle
          );
      end
      if (cells_if.valid && !cells_if.ready) stalls++;

      // Outputs
      if (packets_if.link_valid) link_next[packets_if.link_from] = packets_if.link_to;
      if (packets_if.packet_valid && packets_if.packet_ready) check_packet(packets_if.packet);
      if (packets_if.free_valid && packets_if.free_ready)
        check_free(packets_if.free_head, packets_if.free_cells);
      if (status_if.skip_valid) skip_seen[status_if.skip_source]++;
      if (int'(dut.u_done.count) > done_peak) done_peak = int'(dut.u_done.count);
      if (mc_done_if.valid) begin
        longint key;
        key = model.done_key(int'(mc_done_if.source), int'(mc_done_if.tclass),
                             int'(mc_done_if.packet_seq));
        if (!cfg.mc_permit_enable) error("done report while permits are off");
        if (done_seen.exists(key)) done_seen[key]++;
        else done_seen[key] = 1;
        done_reports++;
      end
      if (timer_hold) held_cycles++;

      // Measure how long an overrun holds the input
      if (dut.u_arrival.held) hold_length++;
      else hold_length = 0;
      if (hold_length > longest_hold) longest_hold = hold_length;
      if (events.cell_late) late_seen++;
      if (events.window_overrun) overrun_seen++;
      if (events.packet_dropped) dropped_seen++;
      if (events.cell_skipped) skipped_seen++;

      // Every waiting head that may leave must leave soon
      if (cycle % 64 == 0) begin
        for (int source = 0; source < CONTEXTS; source++) begin
          if (model.waiting_count[source] != 0 && model.releasable(source, now)) begin
            if (eligible_since[source] < 0) eligible_since[source] = cycle;
            else if (cycle - eligible_since[source] > LIVENESS_CYCLES) begin
              error($sformatf(
                    "source %0d head %0d ready since cycle %0d",
                    source,
                    model.lowest(
                        source
                    ),
                    eligible_since[source]
                    ));
              eligible_since[source] = cycle;
            end
          end else begin
            eligible_since[source] = -1;
          end
        end
      end

      // Stop the clock in every cycle that begins with a held overrun, and under a hold while the
      // stop budget lasts
      if (cfg.run && !began_held && !(timer_hold && stop_budget != 0)) now++;
      if (!timer_hold || stop_budget > int'(cfg.ero_stop_limit))
        stop_budget = int'(cfg.ero_stop_limit);
      else if (cfg.run && !began_held && stop_budget != 0) stop_budget--;
    end
    cycle++;
    phase_cycle++;

    // Drive cells, ready and the timer hold
    if (!rst_n) begin
      cells_if.valid <= 1'b0;
      packets_if.packet_ready <= 1'b0;
      packets_if.free_ready <= 1'b0;
      timer_hold <= 1'b0;
    end else begin
      if (!cells_if.valid || cells_if.ready) begin
        cells_if.valid <= 1'b0;
        if (traffic_on && deliveries.size() != 0 && deliveries[0].due <= phase_cycle
              && free_slots.size() != 0) begin
          delivery_t next;
          egress_cell_t info;
          next = deliveries.pop_front();
          offer_cell = next.entry_cell;
          offer_slot = free_slots.pop_front();
          slot_state[offer_slot] = 1;
          info = '0;
          info.slot = ESLOT_W'(offer_slot);
          info.link = LINK_ID_W'($urandom_range(15));
          info.src_adapter = ADAPTER_W'(next.entry_cell.source);
          info.dst_lane = LANE_W'(next.entry_cell.lane);
          info.tclass = CLASS_W'(next.entry_cell.tclass);
          info.multicast = next.entry_cell.multicast;
          info.seq = SEQ_W'(next.entry_cell.seq);
          info.packet_seq = SEQ_W'(next.entry_cell.packet_seq);
          info.cell_index = CELL_INDEX_W'(next.entry_cell.index);
          info.first = next.entry_cell.first;
          info.last = next.entry_cell.last;
          info.length = CELL_LEN_W'(next.entry_cell.length);
          cells_if.info  <= info;
          cells_if.valid <= 1'b1;
        end
      end
      packets_if.packet_ready <= ($urandom_range(99) < ready_percent);
      packets_if.free_ready   <= ($urandom_range(99) < ready_percent);
      if (hold_left > 0) begin
        hold_left--;
        timer_hold <= 1'b1;
      end else begin
        timer_hold <= 1'b0;
        if ($urandom_range(999) < hold_percent) hold_left = $urandom_range(400, 50);
      end
    end

  end

  // Reset the design and the model, then wait for the run signal
  task automatic restart(int timeout);
    rst_n = 1'b0;
    cfg = '0;
    cfg.ero_skew_timeout = 16'(timeout);
    cfg.ero_stop_limit = 16'hffff;
    stop_budget = 0;
    traffic_on = 0;
    deliveries.delete();
    repeat (4) @(posedge clk);
    pending.delete();
    free_slots.delete();
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state[slot] = 0;
      link_next[slot]  = 0;
    end
    for (int slot = 0; slot < SLOTS; slot++) free_slots.push_back(slot);
    for (int index = SLOTS - 1; index > 0; index--) begin
      int other = $urandom_range(index);
      int slot = free_slots[index];
      free_slots[index] = free_slots[other];
      free_slots[other] = slot;
    end
    if (model == null) model = new(timeout);
    model.timeout = timeout;
    model.clear();
    model.report_done = 0;
    model.lossless_classes = '0;
    done_seen.delete();
    done_reports = 0;
    foreach (skip_seen[source]) skip_seen[source] = 0;
    foreach (eligible_since[reorder_context]) eligible_since[reorder_context] = -1;
    late_seen = 0;
    restarts_done = 0;
    overrun_seen = 0;
    dropped_seen = 0;
    skipped_seen = 0;
    packets_seen = 0;
    freed_slots = 0;
    releases_seen = 0;
    arrivals = 0;
    stalls = 0;
    now = 0;
    resume_cycle = 0;
    hold_length = 0;
    longest_hold = 0;
    bypassed = 0;
    same_word_cycles = 0;
    both_write_cycles = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (INIT_CYCLES) @(posedge clk);
    cfg.run = 1'b1;
    @(posedge clk);
  endtask

  // Number each source's cells into packets and schedule their arrival
  int start_seq[SOURCES];

  task automatic build_traffic(traffic_t traffic, int timeout);
    int seq[SOURCES];
    int packet_left[SOURCES];
    int packet_seq[SOURCES];
    int packet_index[SOURCES];
    int lane[SOURCES];
    int tclass[SOURCES];
    bit packet_multicast[SOURCES];
    deliveries.delete();
    for (int index = 0; index < traffic.sources; index++) begin
      int source = traffic.first_source + index;
      seq[source] = start_seq[source];
      packet_left[source] = 0;
    end
    for (int sent = 0; sent < traffic.cells; sent++) begin
      int source = traffic.first_source + $urandom_range(traffic.sources - 1);
      model_cell_t entry_cell;
      delivery_t delivery;
      int roll;
      if (packet_left[source] == 0) begin
        packet_left[source] = $urandom_range(traffic.max_packet_cells, 1);
        packet_seq[source] = seq[source];
        packet_index[source] = 0;
        lane[source] = $urandom_range(7);
        tclass[source] = $urandom_range(7);
        packet_multicast[source] = 0;
        if (traffic.multicast_packet_percent != 0)
          packet_multicast[source] = $urandom_range(99) < traffic.multicast_packet_percent;
      end
      entry_cell.source = source;
      entry_cell.seq = seq[source];
      entry_cell.packet_seq = packet_seq[source];
      entry_cell.index = packet_index[source];
      entry_cell.first = packet_index[source] == 0;
      entry_cell.last = packet_left[source] == 1;
      entry_cell.lane = lane[source];
      entry_cell.tclass = tclass[source];
      entry_cell.length = entry_cell.last ? 16 * $urandom_range(16, 1) : 256;
      entry_cell.multicast = $urandom_range(99) < traffic.multicast_percent;
      if (packet_multicast[source]) entry_cell.multicast = 1;
      seq[source] = (seq[source] + 1) & 16'hffff;
      packet_index[source]++;
      packet_left[source]--;

      roll = $urandom_range(99);
      if (roll < traffic.loss_percent) continue;
      delivery.entry_cell = entry_cell;
      delivery.due = sent + $urandom_range(traffic.skew);
      if ($urandom_range(99) < traffic.late_percent)
        delivery.due += timeout + traffic.skew + $urandom_range(200);
      deliveries.push_back(delivery);
      if ($urandom_range(99) < traffic.duplicate_percent) begin
        delivery.due = sent + $urandom_range(traffic.skew + timeout);
        deliveries.push_back(delivery);
      end
    end
    deliveries.sort() with (item.due);
  endtask

  // Skipped numbers not yet reported
  function automatic bit skips_outstanding();
    foreach (skip_seen[source]) if (skip_seen[source] != model.skips[source]) return 1;
    return 0;
  endfunction

  // Deliver the scheduled cells and wait until reorder has drained
  task automatic run_traffic(int timeout, int ready, int hold, longint limit = WATCHDOG_CYCLES);
    longint start = cycle;
    ready_percent = ready;
    hold_percent  = hold;
    deliveries.sort() with (item.due);
    phase_cycle = 0;
    traffic_on  = 1;
    while ((deliveries.size() != 0 || cells_if.valid || pending.size() != 0 || model.waiting_total() != 0
            || model.overrun_pending
            || model.expected_packets.size() != 0 || model.expected_free.size() != 0 || hold_left != 0
            || skips_outstanding())
           && cycle - start < limit) begin
      @(posedge clk);
      if ((cycle - start) % 20000 == 0) begin
        $display("  cycle %0d: %0d arrivals, %0d releases, %0d packets, %0d waiting",
                 cycle - start, arrivals, releases_seen, packets_seen, model.waiting_total());
      end
    end
    hold_percent = 0;
    repeat (timeout + 200) @(posedge clk);
    traffic_on = 0;
    if (cycle - start >= limit) error("watchdog: traffic did not drain");
  endtask

  // Read every per-source counter and compare it with the model
  task automatic check_source_counters();
    int mismatches = 0;
    longint sums[SOURCE_EVENTS] = '{default: 0};
    repeat (140) @(posedge clk);
    for (int source = 0; source < SOURCES; source++) begin
      for (int kind = 0; kind < SOURCE_EVENTS; kind++) begin
        longint expected;
        longint seen;
        case (kind)
          0: expected = model.source_late[source];
          1: expected = model.skips[source];
          2: expected = model.source_timeouts[source];
          default: expected = model.source_overruns[source];
        endcase
        @(negedge clk);
        source_stats_if.read = 1'b1;
        source_stats_if.address = SOURCE_STAT_W'(SOURCE_EVENTS * source + kind);
        @(negedge clk);
        source_stats_if.read = 1'b0;
        seen = longint'(source_stats_if.data);
        sums[kind] += seen;
        if (seen != expected) begin
          mismatches++;
          if (mismatches <= 8)
            error($sformatf("source %0d counter %0d reads %0d, expected %0d", source, kind, seen, expected));
        end
      end
    end
    $display("  per-source counters add to %0d late, %0d skipped, %0d timed out, %0d overruns",
             sums[0], sums[1], sums[2], sums[3]);
    if (sums[0] != late_seen || sums[1] != skipped_seen || sums[3] != overrun_seen)
      error("per-source counters do not add up to the global events");
  endtask

  // Compare the counters with the model
  task automatic check_totals();
    check_source_counters();
    if (model.errors != 0) error($sformatf("%0d model check failures", model.errors));
    if (model.expected_packets.size() != 0)
      error($sformatf("%0d packets missing", model.expected_packets.size()));
    if (model.expected_free.size() != 0)
      error($sformatf("%0d slots never freed", model.expected_free.size()));
    foreach (model.done_expected[key]) begin
      int seen = done_seen.exists(key) ? done_seen[key] : 0;
      if (seen != model.done_expected[key])
        error($sformatf("source %0d class %0d packet %0d reported done %0d times, expected %0d",
                        key >> 19, (key >> 16) & 7, key & 16'hffff, seen, model.done_expected[key]));
    end
    foreach (done_seen[key]) begin
      if (!model.done_expected.exists(key))
        error($sformatf("source %0d class %0d packet %0d reported done, expected never",
                        key >> 19, (key >> 16) & 7, key & 16'hffff));
    end
    if (late_seen != model.late_drops)
      error($sformatf("late count %0d, expected %0d", late_seen, model.late_drops));
    if (overrun_seen != model.overrun_drops) begin
      error($sformatf("overrun count %0d, expected %0d", overrun_seen, model.overrun_drops));
    end
    if (dropped_seen != model.packet_drops) begin
      error($sformatf("packet drops %0d, expected %0d", dropped_seen, model.packet_drops));
    end
    foreach (skip_seen[source]) begin
      if (skip_seen[source] != model.skips[source]) begin
        error($sformatf(
              "source %0d skip pulses %0d, expected %0d",
              source,
              skip_seen[source],
              model.skips[source]
              ));
      end
    end
    begin
      int held = 0;
      foreach (slot_state[slot]) held += slot_state[slot];
      if (held != model.partial_slots())
        error($sformatf("%0d slots held, %0d in partial packets", held, model.partial_slots()));
    end
  endtask

  // Close one test case
  task automatic finish(string name);
    check_totals();
    if (packets_seen != 0) begin
      $display("  last cell to packet handover: %0d to %0d cycles", latency_min, latency_max);
    end
    if (model.done_total != 0 || done_reports != 0)
      $display("  %0d done reports, %0d expected", done_reports, model.done_total);
    $display(
        "  %0d arrivals, %0d releases, %0d packets, %0d freed, %0d late, %0d overruns, %0d skipped, %0d packet drops",
        arrivals, releases_seen, packets_seen, freed_slots, late_seen, overrun_seen, skipped_seen,
             dropped_seen);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // Schedule one cell by hand
  function automatic void schedule(int due, int source, int seq, int packet_seq, int index,
                                   bit last, int lane = 0, int tclass = 0, bit multicast = 0);
    delivery_t delivery;
    delivery.due = due;
    delivery.entry_cell.source = source;
    delivery.entry_cell.seq = seq & 16'hffff;
    delivery.entry_cell.packet_seq = packet_seq & 16'hffff;
    delivery.entry_cell.index = index;
    delivery.entry_cell.first = index == 0;
    delivery.entry_cell.last = last;
    delivery.entry_cell.lane = lane;
    delivery.entry_cell.tclass = tclass;
    delivery.entry_cell.length = last ? 64 : 256;
    delivery.entry_cell.multicast = multicast;
    deliveries.push_back(delivery);
  endfunction

  `include "ero_cases.svh"

  // Watchdog over the whole run
  initial begin
    #(2 * 40_000_000);
    $display("ERROR: global watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    rst_n = 1'b0;
    cfg = '0;
    timer_hold = 1'b0;
    cells_if.valid = 1'b0;
    source_stats_if.read = 1'b0;
    source_stats_if.address = '0;
    peer_reset_if.request = 1'b0;
    peer_reset_if.adapter = '0;
    peer_reset_if.open = '1;
    run_cases();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

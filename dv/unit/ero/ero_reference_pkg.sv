// Reorder and reassembly reference model

package ero_reference_pkg;

  localparam int WINDOW = 1024;
  localparam int SOURCES = 128;
  localparam int CONTEXTS = 2 * SOURCES;
  localparam int IDLE_REBASE = 16384;
  localparam int SLOTS = 8192;

  // Cell as the sender numbered it
  typedef struct {
    int source;
    int seq;
    int packet_seq;
    int index;
    bit first;
    bit last;
    int lane;
    int tclass;
    int length;
    bit multicast;
  } model_cell_t;

  // Packet expected at the output queues
  typedef struct {
    int source;
    int lane;
    int tclass;
    int bytes;
    int slots[$];
  } model_packet_t;

  // Partial packet of one reassembly context
  typedef struct {
    int state;
    int packet_seq;
    int next_index;
    int bytes;
    longint stamp;
    int slots[$];
  } model_flow_t;

  class ero_reference;
    int            timeout;

    // Reorder contexts
    bit            synced             [CONTEXTS];
    int            release_point      [CONTEXTS];
    bit            waiting            [CONTEXTS] [WINDOW];
    int            waiting_seq        [CONTEXTS] [WINDOW];
    int            waiting_slot       [CONTEXTS] [WINDOW];
    longint        waiting_stamp      [CONTEXTS] [WINDOW];
    model_cell_t   waiting_cell       [CONTEXTS] [WINDOW];
    int            waiting_count      [CONTEXTS];
    longint        last_active        [CONTEXTS];

    // Window overrun holding the arrival stage
    bit            overrun_pending;
    int            overrun_source;
    int            overrun_target;
    model_cell_t   held_cell;
    int            held_slot;

    // Reassembly contexts, by source, lane and class
    model_flow_t   flows[int];

    // Expected results
    bit            expected_free[int];
    model_packet_t expected_packets   [      $];
    int            late_drops;
    int            overrun_drops;
    int            packet_drops;
    int            skips              [SOURCES];
    int            source_late        [SOURCES];
    int            source_overruns    [SOURCES];
    int            source_timeouts    [SOURCES];
    int            releases;
    int            errors;

    // Lossless multicast packets that reassembly finished or dropped, by source, class and
    // packet number
    bit            report_done;
    bit      [7:0] lossless_classes;
    int            done_expected[longint];
    int            done_total;

    // Slots of timed-out packets, with the last cycle their free may come
    longint        timeout_due[int];
    int            reassembly_timeouts;
    int            idle_rebases;

    function new(int timeout_cycles);
      timeout = timeout_cycles;
      clear();
    endfunction

    // Forget everything, as after a reset
    function void clear();
      foreach (synced[reorder_context]) begin
        synced[reorder_context] = 0;
        release_point[reorder_context] = 0;
        waiting_count[reorder_context] = 0;
        last_active[reorder_context] = 0;
        for (int entry = 0; entry < WINDOW; entry++) waiting[reorder_context][entry] = 0;
      end
      foreach (skips[source]) begin
        skips[source] = 0;
        source_late[source] = 0;
        source_overruns[source] = 0;
        source_timeouts[source] = 0;
      end
      overrun_pending = 0;
      done_expected.delete();
      done_total = 0;
      flows.delete();
      expected_free.delete();
      expected_packets.delete();
      timeout_due.delete();
      reassembly_timeouts = 0;
      idle_rebases = 0;
      late_drops = 0;
      overrun_drops = 0;
      packet_drops = 0;
      releases = 0;
      errors = 0;
    endfunction

    // Reorder context of a cell, multicast after unicast
    function int context_of(model_cell_t arriving);
      return arriving.source + (arriving.multicast ? SOURCES : 0);
    endfunction

    // Only unicast gaps are reported as skipped
    function void add_skips(int reorder_context, int count);
      if (reorder_context < SOURCES) skips[reorder_context] += count;
    endfunction

    function int distance(int seq, int base);
      return (seq - base) & 16'hffff;
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 20) $display("MODEL ERROR: %s", message);
    endfunction

    // Store or drop an arriving cell, returning "store", "late", "duplicate" or "overrun"
    function string arrive(model_cell_t arriving, int slot, longint now, longint cycle);
      int source = context_of(arriving);
      int entry = arriving.seq % WINDOW;
      int d;

      // A multicast reorder_context that has been quiet for the idle time rebases
      if (arriving.multicast && synced[source] && waiting_count[source] == 0
          && cycle - last_active[source] >= IDLE_REBASE) begin
        synced[source] = 0;
        idle_rebases++;
      end
      last_active[source] = cycle;
      if (!synced[source]) begin
        synced[source] = 1;
        release_point[source] = (arriving.seq - (WINDOW - 1)) & 16'hffff;
      end
      d = distance(arriving.seq, release_point[source]);
      if (d >= 32768) begin
        expected_free[slot] = 1;
        late_drops++;
        source_late[arriving.source]++;
        return "late";
      end
      if (d >= WINDOW) begin
        int seq = lowest(source);
        int target = (arriving.seq - (WINDOW - 1)) & 16'hffff;
        overrun_drops++;
        source_overruns[arriving.source]++;
        if (seq < 0 || distance(
                seq, release_point[source]
            ) >= distance(
                target, release_point[source]
            )) begin
          // Nothing waits below the target, so the window slides at once
          add_skips(source, distance(target, release_point[source]));
          release_point[source] = target;
          d = WINDOW - 1;
        end else begin
          overrun_pending = 1;
          overrun_source = source;
          overrun_target = (arriving.seq - (WINDOW - 1)) & 16'hffff;
          held_cell = arriving;
          held_slot = slot;
          move_to_target();
          return "overrun";
        end
      end
      if (waiting[source][entry]) begin
        expected_free[slot] = 1;
        late_drops++;
        source_late[arriving.source]++;
        return "duplicate";
      end
      waiting[source][entry] = 1;
      waiting_seq[source][entry] = arriving.seq;
      waiting_slot[source][entry] = slot;
      waiting_stamp[source][entry] = now;
      waiting_cell[source][entry] = arriving;
      waiting_count[source]++;
      return "store";
    endfunction

    // Move the release point to the overrun target once nothing waits below it
    function void move_to_target();
      int source = overrun_source;
      int reach = distance(overrun_target, release_point[source]);
      int seq = lowest(source);
      if (!overrun_pending || reach == 0 || reach >= 32768) return;
      if (seq >= 0 && distance(seq, release_point[source]) < reach) return;
      add_skips(source, reach);
      release_point[source] = overrun_target;
    endfunction

    // True while a cell lies below the overrun target of its reorder_context
    function bit below_target(int source, int seq);
      int reach;
      if (!overrun_pending || overrun_source != source) return 0;
      reach = distance(overrun_target, release_point[source]);
      return reach < 32768 && distance(seq, release_point[source]) < reach;
    endfunction

    // Store the held cell when the design lets it in
    function void store_held(longint now, longint cycle);
      string outcome;
      if (!overrun_pending) begin
        fail("design stored a held cell that the model does not hold");
        return;
      end
      overrun_pending = 0;
      if (distance(held_cell.seq, release_point[context_of(held_cell)]) >= WINDOW) begin
        fail($sformatf(
             "source %0d stored %0d before the release point %0d reached its target",
             held_cell.source,
             held_cell.seq,
             release_point[context_of(held_cell)]
             ));
      end
      outcome = arrive(held_cell, held_slot, now, cycle);
      if (outcome != "store")
        fail($sformatf(
             "held cell %0d of source %0d was %s", held_cell.seq, held_cell.source, outcome));
    endfunction

    // Lowest waiting cell of a reorder_context, or -1
    function int lowest(int source);
      if (waiting_count[source] == 0) return -1;
      for (int d = 0; d < WINDOW; d++) begin
        int seq = (release_point[source] + d) & 16'hffff;
        if (waiting[source][seq%WINDOW]) return seq;
      end
      return -1;
    endfunction

    // True when the lowest waiting cell may leave
    function bit releasable(int source, longint now);
      int seq = lowest(source);
      if (seq < 0) return 0;
      return seq == release_point[source] || now - waiting_stamp[source][seq % WINDOW] >= timeout
             || below_target(
          source, seq
      );
    endfunction

    // Check one release decided by the design and pass the cell to reassembly
    function void release_cell(int source, int seq, longint now, longint cycle);
      int expected = lowest(source);
      int entry = seq % WINDOW;
      if (expected < 0) begin
        fail($sformatf("source %0d released %0d with no arriving waiting", source, seq));
        return;
      end
      if (seq != expected) begin
        fail($sformatf(
             "source %0d released %0d, lowest waiting is %0d (release point %0d)",
             source,
             seq,
             expected,
             release_point[source]
             ));
        return;
      end
      if (seq != release_point[source] && now - waiting_stamp[source][entry] < timeout
          && !below_target(
              source, seq
          )) begin
        fail($sformatf(
             "source %0d released %0d over a gap after %0d cycles, timeout %0d",
             source,
             seq,
             now - waiting_stamp[source][entry],
             timeout
             ));
      end
      if (source < SOURCES && seq != release_point[source] && !below_target(source, seq))
        source_timeouts[source]++;
      add_skips(source, distance(seq, release_point[source]));
      last_active[source] = cycle;
      release_point[source]  = (seq + 1) & 16'hffff;
      waiting[source][entry] = 0;
      waiting_count[source]--;
      releases++;
      reassemble(waiting_cell[source][entry], waiting_slot[source][entry], now);
      move_to_target();
    endfunction

    // Key of a done report
    function longint done_key(int source, int tclass, int packet_seq);
      return (longint'(source) << 19) | (longint'(tclass) << 16) | longint'(packet_seq & 16'hffff);
    endfunction

    // Expect a done report for a packet that left a lossless multicast context
    function void note_done(bit multicast, int source, int tclass, int packet_seq);
      longint key;
      if (!report_done || !multicast || !lossless_classes[tclass]) return;
      key = done_key(source, tclass, packet_seq);
      if (done_expected.exists(key)) done_expected[key]++;
      else done_expected[key] = 1;
      done_total++;
    endfunction

    // Apply the reassembly rules to a released cell
    function void reassemble(model_cell_t arriving, int slot, longint now);
      int key = arriving.multicast ? (1 << 16) | (arriving.source << 3) | arriving.tclass
                                   : (arriving.source << 6) | (arriving.lane << 3) | arriving.tclass;
      model_flow_t flow;
      if (!flows.exists(key)) begin
        flow.state = 0;
        flow.packet_seq = 0;
        flow.next_index = 0;
        flow.bytes = 0;
        flows[key] = flow;
      end
      flow = flows[key];
      flow.stamp = now;
      if (arriving.first) begin
        if (flow.state == 1) begin
          note_done(arriving.multicast, arriving.source, arriving.tclass, flow.packet_seq);
          drop_partial(flow);
        end
        flow.slots.delete();
        flow.slots.push_back(slot);
        flow.bytes = arriving.length;
        flow.packet_seq = arriving.packet_seq;
        flow.next_index = 1;
        flow.state = 1;
        if (arriving.last) begin
          note_done(arriving.multicast, arriving.source, arriving.tclass, arriving.packet_seq);
          deliver(flow, arriving);
        end
      end else if (flow.state == 1 && arriving.packet_seq == flow.packet_seq && arriving.index == flow.next_index) begin
        flow.slots.push_back(slot);
        flow.bytes += arriving.length;
        flow.next_index++;
        if (arriving.last) begin
          note_done(arriving.multicast, arriving.source, arriving.tclass, arriving.packet_seq);
          deliver(flow, arriving);
        end
      end else if (flow.state == 1) begin
        note_done(arriving.multicast, arriving.source, arriving.tclass, flow.packet_seq);
        if (arriving.packet_seq != flow.packet_seq)
          note_done(arriving.multicast, arriving.source, arriving.tclass, arriving.packet_seq);
        flow.slots.push_back(slot);
        drop_partial(flow);
        flow.state = arriving.last ? 0 : 2;
        flow.packet_seq = arriving.packet_seq;
      end else if (flow.state == 2 && arriving.packet_seq == flow.packet_seq) begin
        expected_free[slot] = 1;
        if (arriving.last) flow.state = 0;
      end else begin
        note_done(arriving.multicast, arriving.source, arriving.tclass, arriving.packet_seq);
        expected_free[slot] = 1;
        packet_drops++;
        flow.state = arriving.last ? 0 : 2;
        flow.packet_seq = arriving.packet_seq;
      end
      flows[key] = flow;
    endfunction

    function void drop_partial(ref model_flow_t flow);
      foreach (flow.slots[index]) expected_free[flow.slots[index]] = 1;
      flow.slots.delete();
      packet_drops++;
      flow.state = 0;
    endfunction

    function void deliver(ref model_flow_t flow, input model_cell_t arriving);
      model_packet_t packet;
      packet.source = arriving.source;
      packet.lane   = arriving.lane;
      packet.tclass = arriving.tclass;
      packet.bytes  = flow.bytes;
      packet.slots  = flow.slots;
      expected_packets.push_back(packet);
      flow.slots.delete();
      flow.state = 0;
    endfunction

    // Drop partial packets that made no progress for the timeout, allowing the design a few
    // cycles of stamp skew and one walker sweep before the free must come
    function void expire(longint now, int limit, longint cycle, int sweep);
      foreach (flows[key]) begin
        if (flows[key].state == 1 && now - flows[key].stamp >= limit - 4) begin
          if (key[16]) note_done(1, (key >> 3) & 8'h7f, key & 7, flows[key].packet_seq);
          foreach (flows[key].slots[index]) begin
            expected_free[flows[key].slots[index]] = 1;
            timeout_due[flows[key].slots[index]] = cycle + sweep + 64;
          end
          flows[key].slots.delete();
          flows[key].state = 2;
          packet_drops++;
          reassembly_timeouts++;
        end
      end
    endfunction

    // Free a waiting cell that the flush of a restarted peer takes out of its window
    function void flush_release(int reorder_context, int seq);
      int entry = seq % WINDOW;
      if (!waiting[reorder_context][entry] || waiting_seq[reorder_context][entry] != seq) begin
        fail($sformatf("context %0d flushed %0d, which does not wait", reorder_context, seq));
        return;
      end
      expected_free[waiting_slot[reorder_context][entry]] = 1;
      waiting[reorder_context][entry] = 0;
      waiting_count[reorder_context]--;
      release_point[reorder_context] = (seq + 1) & 16'hffff;
    endfunction

    // Drop a cell of a peer whose contexts are being flushed
    function void flush_drop(model_cell_t arriving, int slot);
      expected_free[slot] = 1;
      late_drops++;
      source_late[arriving.source]++;
    endfunction

    // Forget a restarted peer: its contexts rebase and its partial packets are dropped
    function void restart_source(int source);
      foreach (flows[key]) begin
        int flow_source = key[16] ? (key >> 3) & 8'h7f : (key >> 6) & 8'h7f;
        if (flow_source != source) continue;
        if (flows[key].state == 1) begin
          if (key[16]) note_done(1, source, key & 7, flows[key].packet_seq);
          foreach (flows[key].slots[index]) expected_free[flows[key].slots[index]] = 1;
          packet_drops++;
        end
        flows[key].slots.delete();
        flows[key].state = 0;
      end
      foreach (synced[reorder_context]) begin
        if (reorder_context % SOURCES != source) continue;
        if (waiting_count[reorder_context] != 0)
          fail($sformatf("context %0d restarted with %0d cells waiting", reorder_context,
                         waiting_count[reorder_context]));
        synced[reorder_context] = 0;
      end
    endfunction

    // Cells still waiting in reorder
    function int waiting_total();
      int total = 0;
      foreach (waiting_count[source]) total += waiting_count[source];
      return total;
    endfunction

    // Slots held by unfinished packets
    function int partial_slots();
      int total = 0;
      foreach (flows[key]) if (flows[key].state == 1) total += flows[key].slots.size();
      return total;
    endfunction
  endclass

endpackage

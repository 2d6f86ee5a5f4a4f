// Ingress buffer manager testbench

module tb_ibm;
  import bvx_pkg::*;

  localparam longint WATCHDOG_CYCLES = 1_500_000;
  localparam int LANES = 8;
  localparam int SETTLE = 3;
  localparam int TAIL_W = HOST_W / 2;

  // Packet as the model keeps it
  typedef struct {
    int id;
    int queue;
    int bytes;
    int cells;
    int tclass;
    int port;
    int adapter;
    int dst_lane;
    int src_lane;
    bit multicast;
    int group;
    longint submitted;
    int free_low;
    int free_high;
    int refusal;
  } packet_t;

  // Packet being written by one host lane
  typedef struct {
    bit      busy;
    packet_t packet;
    int      written;
    int      allocated;
    int      slots[$];
    bit      no_buffer;
    int      drop;
    bit      lossy_open;
    int      reserve;
  } lane_t;

  // Service request in flight
  typedef struct {
    int      queue;
    longint  budget;
    int      max_packets;
    longint  accepted;
    longint  remaining;
    int      served_packets;
    int      served_cells;
    longint  served_bytes;
    bit      in_packet;
    packet_t current;
    int      next_cell;
    longint  topped_up;
  } service_t;

  logic    clk = 1'b0;
  logic    rst_n;
  config_t cfg;
  logic [PAUSE_W-1:0] pause_out;
  logic    init_done;
  logic [ICOUNT_W-1:0] occupancy;
  ibm_events_t events;
  logic [NUM_MCQS-1:0] mc_pause;

  bvx_hrx_ibm_if host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_enqueue_if enqueue (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_service_if service (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_topup_if topup (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_flush_if unreachable (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_service_done_if service_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bvx_icell_if cells (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_ibm dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .host(host),
      .enqueue(enqueue),
      .service(service),
      .topup(topup),
      .flush(unreachable),
      .mc_pause(mc_pause),
      .service_done(service_done),
      .cells(cells),
      .pause_out(pause_out),
      .init_done(init_done),
      .occupancy(occupancy),
      .events(events)
  );

  // Allocator alone, for the buffer-full rule
  logic                    alloc_release_valid;
  logic [ISLOT_W-1:0]      alloc_release_slot;
  logic                    alloc_discard_valid;
  logic [ISLOT_W-1:0]      alloc_discard_slot;
  logic                    alloc_exclude_valid;
  logic [5:0]              alloc_exclude_subbank;
  logic [1:0]              alloc_free_valid;
  logic [1:0][ISLOT_W-1:0] alloc_free_slot;
  logic [1:0]              alloc_free_pop;
  logic [ISLOT_W:0]        alloc_free_count;

  bvx_ibm_alloc alloc_dut (
      .clk(clk),
      .rst_n(rst_n),
      .release_valid(alloc_release_valid),
      .release_slot(alloc_release_slot),
      .discard_valid(alloc_discard_valid),
      .discard_slot(alloc_discard_slot),
      .exclude_valid(alloc_exclude_valid),
      .exclude_subbank(alloc_exclude_subbank),
      .free_valid(alloc_free_valid),
      .free_slot(alloc_free_slot),
      .free_pop(alloc_free_pop),
      .free_count(alloc_free_count)
  );

  // Test state
  int          passed = 0;
  int          failed = 0;
  longint      cycle = 0;
  int unsigned seed = 32'h1234_5678;
  packet_t     model                  [int]   [$];
  int          ready_queues           [    $];
  int          in_service             [int];
  service_t    services               [    $];
  lane_t       lanes                  [LANES];
  int          next_id = 1;
  int          cell_size_bytes = 128;
  int          queue_set              [    $];
  int          send_percent = 90;
  int          request_percent = 80;
  int          ready_percent = 75;
  int          drop_percent = 10;
  int          max_bytes = 9216;
  int          min_bytes = 64;
  int          packets_to_send = 0;
  bit          single_cell = 1'b0;
  bit          full_budget = 1'b0;
  bit          draining = 1'b0;
  int          burst_max = 8;
  longint      cells_out = 0;
  int          phase_errors = 0;
  int          cover_same_queue = 0;
  int          cover_follow_requests = 0;
  int          cover_follow_on = 0;
  int          cover_topups = 0;
  int          follow_percent = 10;
  int          topup_percent = 0;
  bit          bounded_only = 1'b0;
  int          ends_unreported = 0;
  int          cover_back_to_back = 0;
  int          cover_no_buffer = 0;
  int          cover_discarded = 0;
  int          cover_to_first = 0;
  int          cover_linked = 0;
  int          cover_double = 0;
  int          cover_paused = 0;
  int          last_start_queue = -1;
  longint      last_start_cycle = -10;

  // Multicast backpressure: random class pauses, the last cycle each class was paused, and the
  // services it cut short
  bit          pause_toggling = 1'b0;
  longint      paused_last            [NUM_MCQS] = '{default: -1000};
  int          paused_starts = 0;
  int          cover_pause_cut = 0;
  int          cover_pause_empty = 0;

  // Random numbers from a fixed seed
  function automatic int unsigned random_word();
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 17);
    seed = seed ^ (seed << 5);
    return seed;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return (random_word() % 100) < percent;
  endfunction

  // Expected cell byte, from the packet number and position
  function automatic logic [7:0] data_byte(int id, int cell_number, int position);
    int unsigned mix;
    mix = id * 32'h9e37_79b1 + cell_number * 32'h85eb_ca6b + position * 32'hc2b2_ae35;
    return mix[23:16] ^ 8'(position);
  endfunction

  function automatic logic [SLOT_W-1:0] cell_data(int id, int cell_number);
    logic [SLOT_W-1:0] data;
    for (int position = 0; position < SLOT_BYTES; position++)
    data[8*position+:8] = data_byte(id, cell_number, position);
    return data;
  endfunction

  task automatic fail(string message);
    failed++;
    phase_errors++;
    if (phase_errors <= 10) $display("[tb_ibm] cycle %0d: FAIL %s", cycle, message);
    $fflush;
  endtask

  // Clock, cycle count and watchdog
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[tb_ibm] watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Coverage of buffer collisions, per cell size
  int cover_write_read[3];
  int cover_two_writes_read[3];
  int cover_steered[3];
  int cover_links_read[3];

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (host.cell_write && dut.read_issue) cover_write_read[cfg.cell_size]++;
      if (host.cell_write && host.tail_write && dut.read_issue) cover_two_writes_read[cfg.cell_size]++;
      if (dut.read_ahead && dut.u_alloc.head_valid[dut.read_ahead_slot[ISLOT_W-1-:6]])
        cover_steered[cfg.cell_size]++;
      if (host.link_valid && dut.append.valid && !dut.append.to_first && dut.read_issue)
        cover_links_read[cfg.cell_size]++;
    end
  end

  // Coverage of colliding operations, seen inside the design
  always @(posedge clk) begin
    if (rst_n && dut.u_enqueue.stage_valid && dut.u_dequeue.act_valid &&
        (dut.u_enqueue.stage_queue == dut.u_dequeue.act.queue_id) &&
        (dut.u_dequeue.do_start || dut.u_dequeue.do_cell))
      cover_same_queue++;
    if (rst_n && dut.append.valid) begin
      if (dut.append.to_first) cover_to_first++;
      else cover_linked++;
    end
    if (rst_n && dut.u_dequeue.follow_on) cover_follow_on++;
    if (rst_n && dut.u_dequeue.do_start) begin
      if ((dut.u_dequeue.act.queue_id == last_start_queue) && (last_start_cycle == cycle - 1))
        cover_back_to_back++;
      last_start_queue = dut.u_dequeue.act.queue_id;
      last_start_cycle = cycle;
    end
  end

  // Choose a packet for a lane
  function automatic packet_t new_packet(int lane);
    packet_t packet;
    packet.id = next_id++;
    packet.queue = queue_set[random_range(0, queue_set.size()-1)];
    if (single_cell) packet.bytes = random_range(min_bytes, cell_size_bytes);
    else if (chance(50)) packet.bytes = random_range(min_bytes, 600);
    else packet.bytes = random_range(min_bytes, max_bytes);
    packet.cells = (packet.bytes + cell_size_bytes - 1) / cell_size_bytes;
    packet.multicast = (packet.queue >= NUM_VOQS);
    packet.tclass = packet.multicast ? packet.queue - NUM_VOQS : packet.queue % NUM_CLASSES;
    packet.port = packet.multicast ? random_range(0, NUM_FPORTS - 1) : packet.queue / NUM_CLASSES;
    packet.adapter = random_range(0, NUM_ADAPTERS - 1);
    packet.dst_lane = random_range(0, NUM_LANES - 1);
    packet.src_lane = lane;
    packet.group = random_range(0, NUM_MC_GROUPS - 1);
    return packet;
  endfunction

  // Host outputs for the next cycle, as host receive registers them
  typedef struct {
    bit                            cell_write;
    logic [ISLOT_W-1:0]            cell_slot;
    logic [SLOT_W-1:0]             cell_data;
    bit                            tail_write;
    logic [ISLOT_W-1:0]            tail_slot;
    logic [TAIL_W-1:0]        tail_data;
    bit                            link_valid;
    logic [ISLOT_W-1:0]            link_from;
    logic [ISLOT_W-1:0]            link_to;
    bit                            packet_valid;
    ingress_packet_t               packet;
    logic [ISLOT_W-1:0]            packet_second;
    logic [ISLOT_W-1:0]            packet_third;
    bit                            over_class;
    bit                            over_headroom;
    logic [CELL_INDEX_W:0]         counted;
  } staged_t;

  staged_t staged;
  int      double_percent = 70;
  bit      honor_pause = 1'b0;
  int      cover_lossy_stopped = 0;
  int      lossless_no_buffer = 0;
  int      cover_shared_pause = 0;
  int      cover_early[3];

  // Lossy packets in progress at a maximum packet each, as host receive keeps them
  int      lossy_reserve = 0;
  bit      lossy_room = 1'b0;

  // Slots counted for pause per source lane and class from the packet ends of a phase with
  // no service, and the flows that must show pause in the next cycle
  int      end_held[NUM_LANES*NUM_CLASSES];
  int      end_dropped[NUM_LANES*NUM_CLASSES];
  bit      pause_due[NUM_LANES*NUM_CLASSES];
  bit      pause_due_next[NUM_LANES*NUM_CLASSES];

  // A dropped packet counts for a few cycles after its end and can raise pause, so keep
  // the highest count each flow could have had
  int      recent_dropped[NUM_LANES*NUM_CLASSES];
  longint  recent_until[NUM_LANES*NUM_CLASSES];
  int      peak_held[NUM_LANES*NUM_CLASSES];
  bit      pause_timed = 1'b0;
  int      cover_pause_timed = 0;

  // Slots taken per source lane and class, from the pop to departure or discard
  int      flow_pops[NUM_LANES*NUM_CLASSES];
  int      flow_delivered[NUM_LANES*NUM_CLASSES];
  int      flow_discarded[NUM_LANES*NUM_CLASSES];
  int      flow_settled[NUM_LANES*NUM_CLASSES];
  int      discard_flow_at[$];

  // Put last cycle's writes, link and packet end on the interface
  task automatic apply_staged();
    host.cell_write    = staged.cell_write;
    host.cell_slot     = staged.cell_slot;
    host.cell_data     = staged.cell_data;
    host.tail_write    = staged.tail_write;
    host.tail_slot     = staged.tail_slot;
    host.tail_data     = staged.tail_data;
    host.link_valid    = staged.link_valid;
    host.link_from     = staged.link_from;
    host.link_to       = staged.link_to;
    host.packet_valid  = staged.packet_valid;
    host.packet        = staged.packet;
    host.packet_second = staged.packet_second;
    host.packet_third  = staged.packet_third;
    host.packet_over_class = staged.over_class;
    host.packet_over_headroom = staged.over_headroom;
    host.packet_counted = staged.counted;
    staged.over_class   = 1'b0;
    staged.over_headroom = 1'b0;
    staged.cell_write   = 1'b0;
    staged.tail_write   = 1'b0;
    staged.link_valid   = 1'b0;
    staged.packet_valid = 1'b0;
  endtask

  task automatic clear_host();
    staged.over_class   = 1'b0;
    staged.over_headroom = 1'b0;
    staged.cell_write   = 1'b0;
    staged.tail_write   = 1'b0;
    staged.link_valid   = 1'b0;
    staged.packet_valid = 1'b0;
    apply_staged();
    host.free_pop = '0;
    host.end_valid = 1'b0;
  endtask

  // Drive one host step: one cell of one lane, or its last two cells when the
  // last is short enough for a tail write
  task automatic drive_host();
    drive_lane();
    lossy_room = (int'(host.lossy_spare) >= lossy_reserve + int'(host.max_cells));
  endtask

  task automatic drive_lane();
    int lane;
    int cell_number;
    int last_length;
    bit both;
    bit counted_open;
    int counted;
    int flow;
    lane_t state;
    logic [SLOT_W-1:0] data;
    apply_staged();
    host.free_pop = '0;
    host.pop_class = '0;
    host.pop_lane = '0;
    host.end_valid = 1'b0;
    host.end_lane = '0;
    host.end_class = '0;
    host.end_cells = '0;
    if (!host.ready || !chance(send_percent)) return;
    lane  = random_range(0, LANES - 1);
    state = lanes[lane];
    if (!state.busy) begin
      if (packets_to_send == 0) return;
      state.packet = new_packet(lane);
      if (honor_pause && pause_out[state.packet.src_lane*NUM_CLASSES+state.packet.tclass]) return;
      packets_to_send--;
      state.busy = 1'b1;
      state.written = 0;
      state.allocated = 0;
      state.slots.delete();
      state.no_buffer = 1'b0;
      state.drop = chance(drop_percent) ? random_range(1, 5) : 0;
      state.lossy_open = 1'b0;
      state.packet.refusal = 0;

      // Admit at the first cell as host receive does
      if (cfg.lossless[state.packet.tclass]) begin
        if (!host.flow_room[lane*NUM_CLASSES+state.packet.tclass]) state.packet.refusal = 2;
      end else if (!lossy_room) begin
        state.no_buffer = 1'b1;
        cover_lossy_stopped++;
      end else if (!host.class_room[state.packet.tclass]) begin
        state.packet.refusal = 1;
      end else begin
        state.lossy_open = 1'b1;
        state.reserve = int'(host.max_cells);
        lossy_reserve += state.reserve;
      end
      cover_early[state.packet.refusal]++;
    end
    cell_number = state.written;
    last_length = state.packet.bytes - (state.packet.cells - 1) * cell_size_bytes;
    both = (cell_number == state.packet.cells - 2) && (last_length <= TAIL_W / 8) &&
           chance(double_percent);

    // Count for pause what the last step would take, as host receive does before its grant
    counted_open = !state.no_buffer && (state.packet.refusal == 0);
    counted = counted_open ? state.allocated + ((both && host.free_valid[1]) ? 2 : 1) : 0;

    // Take a slot unless the packet was refused or already lost one
    host.pop_class = CLASS_W'(state.packet.tclass);
    host.pop_lane  = LANE_W'(lane);
    if (!state.no_buffer && (state.packet.refusal == 0)) begin
      if (both && host.free_valid[1]) begin
        host.free_pop = 2'b11;
        flow_pops[lane*NUM_CLASSES+state.packet.tclass] += 2;
        state.slots.push_back(int'(host.free_slot[0]));
        state.slots.push_back(int'(host.free_slot[1]));
        state.allocated += 2;
        staged.cell_write = 1'b1;
        staged.cell_slot  = host.free_slot[0];
        staged.cell_data  = cell_data(state.packet.id, cell_number);
        data = cell_data(state.packet.id, cell_number + 1);
        staged.tail_write = 1'b1;
        staged.tail_slot  = host.free_slot[1];
        staged.tail_data  = data[TAIL_W-1:0];
        if (cell_number >= 3) begin
          staged.link_valid = 1'b1;
          staged.link_from = ISLOT_W'(state.slots[cell_number-3]);
          staged.link_to = host.free_slot[0];
        end
        cover_double++;
        state.written++;
      end else if (host.free_valid[0]) begin
        host.free_pop = 2'b01;
        flow_pops[lane*NUM_CLASSES+state.packet.tclass]++;
        state.slots.push_back(int'(host.free_slot[0]));
        state.allocated++;
        staged.cell_write = 1'b1;
        staged.cell_slot  = host.free_slot[0];
        staged.cell_data  = cell_data(state.packet.id, cell_number);
        if ((cell_number >= 3) && (cell_number != state.packet.cells - 1)) begin
          staged.link_valid = 1'b1;
          staged.link_from = ISLOT_W'(state.slots[cell_number-3]);
          staged.link_to = host.free_slot[0];
        end
      end else begin
        state.no_buffer = 1'b1;
        cover_no_buffer++;
        if (cfg.lossless[state.packet.tclass]) lossless_no_buffer++;
      end
    end
    state.written++;

    // End the packet on its last cell
    if (state.written >= state.packet.cells) begin
      flow = state.packet.src_lane * NUM_CLASSES + state.packet.tclass;
      if (counted_open) begin
        host.end_valid = 1'b1;
        host.end_lane  = LANE_W'(state.packet.src_lane);
        host.end_class = CLASS_W'(state.packet.tclass);
        host.end_cells = (CELL_INDEX_W + 1)'(counted);
        end_held[flow] += counted;
        if (state.no_buffer || (state.drop != 0)) begin
          end_dropped[flow] += counted;
          if (cycle > recent_until[flow]) recent_dropped[flow] = 0;
          recent_dropped[flow] += counted;
          recent_until[flow] = cycle + 8;
        end else if (end_held[flow] - end_dropped[flow] > int'(cfg.ing_xoff_level)) begin
          pause_due_next[flow] = 1'b1;
        end
        if (end_held[flow] - end_dropped[flow] + ((cycle <= recent_until[flow]) ? recent_dropped[flow] : 0) >
            peak_held[flow])
          peak_held[flow] = end_held[flow] - end_dropped[flow] + ((cycle <= recent_until[flow]) ? recent_dropped[flow] : 0);
      end
      staged.counted = (CELL_INDEX_W + 1)'(counted);
      if (state.lossy_open) lossy_reserve -= state.reserve;
      staged.packet_valid = 1'b1;
      staged.packet = '0;
      staged.packet.drop = state.no_buffer ? DROP_BUFFER : drop_reason_e'(state.drop);
      staged.packet.head = (state.allocated > 0) ? ISLOT_W'(state.slots[0]) : '0;
      staged.packet.tail = (state.allocated > 0) ? ISLOT_W'(state.slots[state.allocated-1]) : '0;
      staged.packet_second = (state.allocated > 1) ? ISLOT_W'(state.slots[1]) : '0;
      staged.packet_third = (state.allocated > 2) ? ISLOT_W'(state.slots[2]) : '0;
      staged.packet.cells = (CELL_INDEX_W + 1)'(state.allocated);
      staged.packet.bytes = PKT_LEN_W'(state.packet.bytes);
      staged.packet.dst_port = FPORT_W'(state.packet.port);
      staged.packet.dst_adapter = ADAPTER_W'(state.packet.adapter);
      staged.packet.dst_lane = LANE_W'(state.packet.dst_lane);
      staged.packet.tclass = CLASS_W'(state.packet.tclass);
      staged.packet.src_lane = LANE_W'(state.packet.src_lane);
      staged.packet.multicast = state.packet.multicast;
      staged.packet.mc_group = MCGROUP_W'(state.packet.group);
      staged.over_class = (staged.packet.drop == DROP_NONE) && (state.packet.refusal == 1);
      staged.over_headroom = (staged.packet.drop == DROP_NONE) && (state.packet.refusal == 2);
      if (staged.packet.drop == DROP_NONE) begin
        state.packet.submitted = cycle + 1;
        state.packet.free_high = ING_SLOTS - pops_total + delivered_total + discard_cells_total + 16;
        state.packet.free_low  = ING_SLOTS - pops_total + delivered_total + settled_discard_cells() - 6;
        appended.push_back(state.packet);
      end else begin
        cover_discarded++;
        note_discard(state.allocated, lane * NUM_CLASSES + state.packet.tclass);
      end
      state.busy = 1'b0;
    end
    lanes[lane] = state;
  endtask

  function automatic bit lanes_idle();
    foreach (lanes[lane]) if (lanes[lane].busy) return 1'b0;
    return 1'b1;
  endfunction

  // Offer a service request, mostly for a queue with packets
  task automatic drive_service();
    int queue;
    int pick;
    if (service.valid) return;
    if (!chance(request_percent)) return;
    if (draining && (ready_queues.size() == 0) && (packets_to_send == 0) && lanes_idle()) return;
    if (full_budget && (ready_queues.size() == 0) && (follow_percent > 0)) begin
      queue = queue_set[random_range(0, queue_set.size()-1)];
      if (model[queue].size() == 0) return;
    end else if ((ready_queues.size() > 0) && (full_budget || !chance(5))) begin
      pick  = chance(70) ? 0 : random_range(0, ready_queues.size() - 1);
      queue = ready_queues[pick];
      ready_queues.delete(pick);
    end else begin
      if (full_budget) return;
      queue = queue_set[random_range(0, queue_set.size()-1)];
      if (in_service.exists(queue) && !chance(follow_percent)) return;
      foreach (ready_queues[index]) begin
        if (ready_queues[index] == queue) begin
          ready_queues.delete(index);
          break;
        end
      end
    end
    if (in_service.exists(queue)) begin
      in_service[queue]++;
      cover_follow_requests++;
    end else begin
      in_service[queue] = 1;
    end
    service.valid = 1'b1;
    service.queue_id = IQUEUE_W'(queue);
    case (full_budget ? 2 : random_range(
        0, 3
    ))
      0: service.budget = BALANCE_W'(random_range(1, 300));
      1: service.budget = BALANCE_W'(random_range(1, 20000));
      // Budget and top-ups together stay below 2^21 bytes, as credit accounting keeps them
      2: service.budget = (topup_percent > 0) ? BALANCE_W'(random_range(1, 100000)) : '1;
      default: service.budget = BALANCE_W'(random_range(0, 3000));
    endcase
    service.max_packets = full_budget ?
        8'(burst_max) : ((chance(3) && !bounded_only) ? 8'd0 :
                         (chance(20) ? 8'd255 : 8'(random_range(1, burst_max))));
  endtask

  // Offer a credit top-up, mostly for a queue in the engine. The engine registers it and
  // adds it in the next cycle to the active service of its queue, else to the oldest
  // waiting one, else to the one being loaded, else to the one in the first cycle of its
  // table read. The model follows the engine order, in which
  // the services that have ended but not yet reported come first.
  bit topup_sent = 1'b0;
  int topup_sent_queue;
  int topup_sent_bytes;

  task automatic apply_topup();
    int target;
    int position;
    bit expect_act;
    int expect_pending;
    bit expect_loaded;
    bit expect_fetch;
    if (!topup_sent) return;
    topup_sent = 1'b0;
    target = -1;
    position = ends_unreported;
    expect_act = 1'b0;
    expect_pending = -1;
    expect_loaded = 1'b0;
    expect_fetch = 1'b0;
    if (dut.u_dequeue.act_valid) begin
      if (int'(dut.u_dequeue.act.queue_id) == topup_sent_queue) begin
        expect_act = 1'b1;
        if (!dut.u_dequeue.ends) target = position;
      end
      position++;
    end
    for (int index = 0; index < 4; index++) begin
      if (!dut.u_dequeue.pending_valid[index]) continue;
      if (!expect_act && (expect_pending < 0) && (int'(dut.u_dequeue.pending[index].queue_id) == topup_sent_queue)) begin
        expect_pending = index;
        target = position;
      end
      position++;
    end
    if (!expect_act && (expect_pending < 0) && dut.u_dequeue.read_valid &&
        (int'(dut.u_dequeue.read_queue) == topup_sent_queue)) begin
      expect_loaded = 1'b1;
      target = position;
    end
    if (dut.u_dequeue.read_valid) position++;
    if (!expect_act && (expect_pending < 0) && !expect_loaded && dut.u_dequeue.fetch_valid &&
        (int'(dut.u_dequeue.fetch_queue) == topup_sent_queue)) begin
      expect_fetch = 1'b1;
      target = position;
    end
    if ((dut.u_dequeue.topup_act != expect_act) || (dut.u_dequeue.topup_loaded != expect_loaded) ||
        (dut.u_dequeue.topup_fetch != expect_fetch) ||
        (dut.u_dequeue.topup_pending != ((expect_pending < 0) ? 4'b0000 : 4'(1 << expect_pending))))
      fail($sformatf("top-up for queue %0d landed in the wrong service", topup_sent_queue));
    if (target >= 0) begin
      if (target >= services.size()) begin
        fail("top-up for a service the model does not hold");
        return;
      end
      services[target].budget += topup_sent_bytes;
      services[target].remaining += topup_sent_bytes;
      services[target].topped_up = cycle;
      cover_topups++;
    end
  endtask

  task automatic drive_topup();
    int queue;
    if (!rst_n || !chance(topup_percent)) return;
    if ((services.size() > 0) && chance(85)) queue = services[random_range(0, services.size() - 1)].queue;
    else queue = queue_set[random_range(0, queue_set.size()-1)];
    topup_sent = 1'b1;
    topup_sent_queue = queue;
    topup_sent_bytes = random_range(1, 3000);
    topup.valid = 1'b1;
    topup.queue_id = IQUEUE_W'(queue);
    topup.bytes = BALANCE_W'(topup_sent_bytes);
    topup.cells = '0;
  endtask

  // Record an accepted request
  task automatic take_request();
    service_t entry;
    entry.queue = int'(service.queue_id);
    entry.budget = longint'(service.budget);
    entry.remaining = entry.budget;
    entry.max_packets = int'(service.max_packets);
    entry.accepted = cycle;
    entry.served_packets = 0;
    entry.served_cells = 0;
    entry.served_bytes = 0;
    entry.in_packet = 1'b0;
    entry.next_cell = 0;
    entry.topped_up = -100;
    services.push_back(entry);
  endtask

  // Check one cell against the model
  task automatic check_cell();
    service_t entry;
    int expected_length;
    logic [SLOT_W-1:0] expected;
    if (services.size() == 0) begin
      fail("cell with no service in flight");
      return;
    end
    entry = services[0];
    if (int'(cells.info.queue_id) != entry.queue) begin
      fail($sformatf("cell for queue %0d while serving %0d", cells.info.queue_id, entry.queue));
      return;
    end
    if (!entry.in_packet) begin
      while ((model[entry.queue].size() > 0) && flushed_packet(model[entry.queue][0]))
        drop_flushed(entry);
      if (!cells.info.first) fail("packet does not start with a first cell");
      if (model[entry.queue].size() == 0) begin
        fail($sformatf("cell from queue %0d that holds no packet", entry.queue));
        return;
      end
      if (entry.remaining <= 0) fail("packet started with no budget left");
      if ((entry.max_packets != 0) && (entry.served_packets >= entry.max_packets))
        fail("packet started past max_packets");
      entry.current   = model[entry.queue].pop_front();
      entry.in_packet = 1'b1;
      entry.next_cell = 0;
      entry.served_packets++;
      entry.served_bytes += entry.current.bytes;
      entry.remaining -= entry.current.bytes;
    end
    expected_length = (entry.next_cell == entry.current.cells - 1) ?
        entry.current.bytes - entry.next_cell * cell_size_bytes : cell_size_bytes;
    if ((int'(cells.info.cell_index) != entry.next_cell) || (cells.info.first != (entry.next_cell == 0)) ||
        (cells.info.last != (entry.next_cell == entry.current.cells - 1)) ||
        (int'(cells.info.length) != expected_length) ||
        (int'(cells.info.packet_bytes) != entry.current.bytes) ||
        (int'(cells.info.tclass) != entry.current.tclass) ||
        (int'(cells.info.dst_port) != entry.current.port) ||
        (int'(cells.info.dst_adapter) != entry.current.adapter) ||
        (int'(cells.info.dst_lane) != entry.current.dst_lane) ||
        (cells.info.multicast != entry.current.multicast) ||
        (int'(cells.info.mc_group) != entry.current.group))
      fail($sformatf(
           "cell info of packet %0d cell %0d: index %0d first %0d last %0d length %0d bytes %0d",
           entry.current.id,
           entry.next_cell,
           cells.info.cell_index,
           cells.info.first,
           cells.info.last,
           cells.info.length,
           cells.info.packet_bytes
           ));
    expected = cell_data(entry.current.id, entry.next_cell);
    for (int position = 0; position < expected_length; position++) begin
      if (cells.data[8*position+:8] !== expected[8*position+:8]) begin
        fail($sformatf(
             "data of packet %0d cell %0d byte %0d", entry.current.id, entry.next_cell, position));
        break;
      end
    end
    entry.served_cells++;
    entry.next_cell++;
    delivered_total++;
    flow_delivered[entry.current.src_lane*NUM_CLASSES+entry.current.tclass]++;
    voq_occupancy[entry.queue]--;
    class_occupancy[entry.current.tclass]--;
    flow_occupancy[entry.current.src_lane*NUM_CLASSES+entry.current.tclass]--;
    if (entry.next_cell == entry.current.cells) entry.in_packet = 1'b0;
    services[0] = entry;
    cells_out++;
  endtask

  // A service drops whole packets toward a flushed adapter when it reaches them
  int flush_dropped = 0;

  function automatic bit flushed_packet(packet_t packet);
    return !packet.multicast && unreachable.flush[packet.adapter];
  endfunction

  task automatic drop_flushed(inout service_t entry);
    packet_t packet;
    packet = model[entry.queue].pop_front();
    if (!flushed_packet(packet))
      fail($sformatf("packet %0d toward adapter %0d dropped by a flush", packet.id, packet.adapter));
    entry.served_packets++;
    entry.served_cells += packet.cells;
    entry.served_bytes += packet.bytes;
    entry.remaining -= packet.bytes;
    delivered_total += packet.cells;
    flow_delivered[packet.src_lane*NUM_CLASSES+packet.tclass] += packet.cells;
    add_occupancy(packet, -1);
    flush_dropped++;
  endtask

  // Check one end of service against the model
  task automatic check_done();
    service_t entry;
    bit old_packet_left;
    if (services.size() == 0) begin
      fail("service_done with no request");
      return;
    end
    entry = services.pop_front();
    ends_unreported--;
    if (int'(service_done.queue_id) != entry.queue) fail("service_done out of request order");
    while (!entry.in_packet && (int'(service_done.packets) > entry.served_packets) &&
           (model[entry.queue].size() > 0) && flushed_packet(model[entry.queue][0]))
      drop_flushed(entry);
    if (entry.in_packet) fail("service_done in the middle of a packet");
    if ((int'(service_done.packets) != ((entry.served_packets > 255) ? 255 : entry.served_packets)) ||
        (int'(service_done.cells) != entry.served_cells) ||
        (longint'(service_done.bytes) != (entry.served_bytes % (longint'(1) << BALANCE_W))))
      fail($sformatf(
           "service_done totals %0d/%0d/%0d, expected %0d/%0d/%0d",
           service_done.packets,
           service_done.cells,
           service_done.bytes,
           entry.served_packets,
           entry.served_cells,
           entry.served_bytes
           ));

    // Packets queued well before the request must have been taken while budget lasted
    old_packet_left = 1'b0;
    foreach (model[entry.queue][index]) begin
      if (model[entry.queue][index].submitted < entry.accepted - SETTLE) old_packet_left = 1'b1;
    end
    // A multicast service whose class was paused while it was in the engine may end early
    if ((entry.queue >= NUM_VOQS) && (paused_last[entry.queue-NUM_VOQS] >= entry.accepted)) begin
      if (old_packet_left && (entry.remaining > 0) &&
          ((entry.max_packets == 0) || (entry.served_packets < entry.max_packets)))
        cover_pause_cut++;
      if (service_done.packets == '0) cover_pause_empty++;
      old_packet_left = 1'b0;
    end

    // A top-up counts for the decision to go on only from the cycle after it lands, so a
    // service that ended near one may leave budget unused
    if (old_packet_left && (entry.remaining > 0) && (entry.max_packets != 0) &&
        (entry.served_packets < entry.max_packets) && (cycle - entry.topped_up > 20))
      fail($sformatf("queue %0d left packets with budget and packets to spare: budget %0d left %0d, %0d of %0d packets, accepted %0d, top-up %0d",
                     entry.queue, entry.budget, entry.remaining, entry.served_packets, entry.max_packets,
                     entry.accepted, entry.topped_up));

    // Empty flag against the model
    if (service_done.empty && (model[entry.queue].size() > 0) &&
        (model[entry.queue][0].submitted < cycle - SETTLE))
      fail($sformatf("queue %0d reported empty with packets", entry.queue));
    if (!service_done.empty && (model[entry.queue].size() == 0))
      fail($sformatf("queue %0d reported not empty with none", entry.queue));
    in_service[entry.queue]--;
    if (in_service[entry.queue] == 0) begin
      in_service.delete(entry.queue);
      if ((model[entry.queue].size() > 0) && !(entry.queue inside {ready_queues}))
        ready_queues.push_back(entry.queue);
    end
  endtask

  // Enqueue events against the model
  int enqueue_events = 0;
  bit request_taken = 1'b0;
  int enqueued_events = 0;
  int discarded_events = 0;
  packet_t appended[$];

  // Admission reference: occupancy per queue, class and source lane in slots, counted from
  // append to departure, and the free slots known within a range at each packet end
  int     pops_total = 0;
  int     delivered_total = 0;
  int     discard_cells_total = 0;
  int     discard_cells_at[$];
  longint discard_cycle_at[$];
  int     settled_discards = 0;
  int     voq_occupancy[int];
  int     class_occupancy[NUM_CLASSES];
  int     flow_occupancy[NUM_LANES*NUM_CLASSES];
  int     flow_low_since[NUM_LANES*NUM_CLASSES];
  bit     check_admit = 1'b0;
  int     admit_checked = 0;
  int     admit_ambiguous = 0;
  int     refused_count[5];

  task automatic note_discard(int slots, int flow);
    discard_cells_total += slots;
    discard_cells_at.push_back(slots);
    discard_cycle_at.push_back(cycle);
    discard_flow_at.push_back(flow);
    flow_discarded[flow] += slots;
  endtask

  // A dropped chain is surely back after the walker has had time for every chain ahead of it
  function automatic int settled_discard_cells();
    while ((discard_cycle_at.size() > 0) && (discard_cycle_at[0] < cycle - 2000)) begin
      flow_settled[discard_flow_at[0]] += discard_cells_at[0];
      settled_discards += discard_cells_at.pop_front();
      void'(discard_cycle_at.pop_front());
      void'(discard_flow_at.pop_front());
    end
    return settled_discards;
  endfunction

  task automatic add_occupancy(packet_t packet, int sign);
    if (!voq_occupancy.exists(packet.queue)) voq_occupancy[packet.queue] = 0;
    voq_occupancy[packet.queue] += sign * packet.cells;
    class_occupancy[packet.tclass] += sign * packet.cells;
    flow_occupancy[packet.src_lane*NUM_CLASSES+packet.tclass] += sign * packet.cells;
  endtask

  // Refusal at the packet end from the queue rule: 0 taken, 1 queue limit. The class and
  // headroom rules act at the first cell and are checked on the flags.
  function automatic int expected_refusal(packet_t packet, int free);
    int scaled;
    int limit;
    int queued;
    queued = voq_occupancy.exists(packet.queue) ? voq_occupancy[packet.queue] : 0;
    if (cfg.lossless[packet.tclass] || !cfg.ing_admit_enable) return 0;
    scaled = (free >> cfg.ing_voq_shift) >> cfg.ing_class_scale[2*packet.tclass+:2];
    limit  = (scaled > int'(cfg.ing_admit_minimum)) ? scaled : int'(cfg.ing_admit_minimum);
    if (queued + packet.cells > limit) return 1;
    return 0;
  endfunction

  // Compare a decision with the rules where the free-slot range leaves no doubt
  task automatic check_admission(packet_t packet, int seen);
    int low;
    int high;
    if (!check_admit) return;
    low  = expected_refusal(packet, packet.free_low);
    high = expected_refusal(packet, packet.free_high);
    if (low != high) begin
      admit_ambiguous++;
      return;
    end
    admit_checked++;
    if (low != seen)
      fail($sformatf("packet %0d of class %0d (%0d cells, queue holds %0d): decision %0d, expected %0d",
                     packet.id, packet.tclass, packet.cells,
                     voq_occupancy.exists(packet.queue) ? voq_occupancy[packet.queue] : 0, seen, low));
  endtask

  // A refused packet leaves the order of good packets like an appended one
  task automatic check_refusal();
    packet_t packet;
    int reason;
    reason = events.drop_voq_limit ? 1 : (events.drop_class_limit ? 2 : 3);
    if ($countones({events.drop_voq_limit, events.drop_class_limit, events.drop_headroom}) != 1)
      fail("more than one refusal reason at once");
    if (appended.size() == 0) begin
      fail("refusal with no packet");
      return;
    end
    packet = appended.pop_front();
    refused_count[reason]++;
    cover_discarded++;

    if (packet.refusal != 0) begin
      if (reason != packet.refusal + 1)
        fail($sformatf("packet %0d refused at its first cell for reason %0d, counted as %0d",
                       packet.id, packet.refusal + 1, reason));
      return;
    end
    note_discard(packet.cells, packet.src_lane * NUM_CLASSES + packet.tclass);
    if (cfg.lossless[packet.tclass] && (reason != 3))
      fail($sformatf("lossless packet %0d refused by a threshold", packet.id));
    check_admission(packet, reason);
  endtask

  // A packet toward a flushed adapter is dropped at its append, seen in the enqueue stage a
  // cycle before the other refusals, whose packets ended earlier
  int flushed_events = 0;

  task automatic check_flush_refusal();
    packet_t packet;
    if (appended.size() == 0) begin
      fail("flush refusal with no packet");
      return;
    end
    packet = appended.pop_front();
    refused_count[4]++;
    cover_discarded++;
    if (packet.multicast || !unreachable.flush[packet.adapter] || (packet.refusal != 0))
      fail($sformatf("packet %0d to adapter %0d dropped by a flush", packet.id, packet.adapter));
    note_discard(packet.cells, packet.src_lane * NUM_CLASSES + packet.tclass);
  endtask

  // The shared pause may hold while the free slots can be under the shared XON level
  function automatic bit shared_pause_possible();
    return (ING_SLOTS - pops_total + delivered_total + settled_discard_cells() - 16) <
           int'(cfg.ing_shared_xon) + 16;
  endfunction

  // Pause follows the lossless source lane and class occupancy, with the XON hysteresis
  task automatic check_pause();
    for (int flow = 0; flow < NUM_LANES * NUM_CLASSES; flow++) begin
      if (pause_timed && cfg.lossless[flow%NUM_CLASSES]) begin
        if (pause_due[flow] && !pause_out[flow])
          fail($sformatf("pause of flow %0d late after a packet end at %0d slots", flow,
                         end_held[flow] - end_dropped[flow]));
        if (pause_due[flow] && pause_out[flow]) cover_pause_timed++;
        if (pause_out[flow] && (end_held[flow] <= int'(cfg.ing_xoff_level)) && !shared_pause_possible())
          fail($sformatf("pause of flow %0d early at %0d slots", flow, end_held[flow]));
      end
      pause_due[flow] = pause_due_next[flow];
      pause_due_next[flow] = 1'b0;
      if (!cfg.lossless[flow%NUM_CLASSES] && pause_out[flow])
        fail($sformatf("pause of lossy flow %0d", flow));
      if (flow_occupancy[flow] <= int'(cfg.ing_xon_level)) flow_low_since[flow]++;
      else flow_low_since[flow] = 0;
      if ((flow_low_since[flow] > 4) && pause_out[flow] && !shared_pause_possible())
        fail($sformatf("pause of flow %0d held at %0d slots", flow, flow_occupancy[flow]));
    end
  endtask

  // Flags and spare against the slots taken per flow, known within a range: cells leave the
  // model up to a dozen cycles after the buffer frees them, dropped chains return within
  // the settle time, and the flags read counts three cycles old
  localparam int OUT_LAG = 12;
  localparam int COUNT_LAG = 6;
  config_t spare_cfg;
  int      spare_settle = 0;
  int      flag_checked = 0;

  function automatic int expected_max_cells();
    int limit;
    int size;
    limit = (int'(cfg.max_packet) < MAX_PACKET) ? int'(cfg.max_packet) : MAX_PACKET;
    size = int'(cell_bytes(cfg.cell_size));
    return (limit + size - 1) / size;
  endfunction

  function automatic int scaled_limit(int free, int shift, int tclass);
    int scaled;
    scaled = (free >> shift) >> cfg.ing_class_scale[2*tclass+:2];
    return (scaled > int'(cfg.ing_admit_minimum)) ? scaled : int'(cfg.ing_admit_minimum);
  endfunction

  // Slots of the flushed packets at the front of every queue in service, which the engine
  // can give back before the model sees them at the next cell or report of that queue
  function automatic int flushed_ahead();
    int total = 0;
    bit counted[int];
    foreach (services[index]) begin
      int queue;
      queue = services[index].queue;
      if (counted.exists(queue) || !model.exists(queue)) continue;
      counted[queue] = 1'b1;
      foreach (model[queue][position]) begin
        if (!flushed_packet(model[queue][position])) break;
        total += model[queue][position].cells;
      end
    end
    return total;
  endfunction

  task automatic check_flags();
    int free_high;
    int free_low;
    int reserved;
    int level;
    int maxc;
    int flow_high[NUM_LANES*NUM_CLASSES];
    int flow_low[NUM_LANES*NUM_CLASSES];
    int class_high[NUM_CLASSES];
    int class_low[NUM_CLASSES];
    int drop_slack;
    if (cfg != spare_cfg) spare_settle = 8;
    spare_cfg = cfg;
    if (spare_settle > 0) begin
      spare_settle--;
      return;
    end
    maxc = expected_max_cells();
    if (int'(host.max_cells) != maxc)
      fail($sformatf("max_cells %0d, expected %0d", host.max_cells, maxc));
    // A packet that a flush drops gives its slots back before the model sees the drop. A
    // service can drop several in a row, so allow every flushed packet at the front of a
    // queue in service, and at least one maximum packet.
    drop_slack = 0;
    if (unreachable.flush != '0) begin
      drop_slack = flushed_ahead();
      if (drop_slack < MAX_CELLS) drop_slack = MAX_CELLS;
    end
    free_high = ING_SLOTS - pops_total + delivered_total + discard_cells_total + OUT_LAG + drop_slack;
    free_low  = ING_SLOTS - pops_total + delivered_total + settled_discard_cells() - COUNT_LAG;
    if (free_low < COUNT_LAG) free_low = COUNT_LAG;
    if (free_high > ING_SLOTS) free_high = ING_SLOTS;
    level     = int'(cfg.ing_xoff_level) + int'(cfg.ing_headroom);
    class_high = '{default: 0};
    class_low  = '{default: 0};
    reserved  = 0;
    for (int flow = 0; flow < NUM_LANES * NUM_CLASSES; flow++) begin
      int lane;
      int tclass;
      lane   = flow / NUM_CLASSES;
      tclass = flow % NUM_CLASSES;
      flow_high[flow] = flow_pops[flow] - flow_delivered[flow] - flow_settled[flow];
      flow_low[flow]  = flow_pops[flow] - flow_delivered[flow] - flow_discarded[flow] - OUT_LAG - drop_slack;
      class_high[tclass] += flow_high[flow];
      class_low[tclass]  += flow_low[flow];

      // Headroom flag of every flow
      if ((flow_high[flow] + COUNT_LAG + maxc + 4 <= level) && !host.flow_room[flow])
        fail($sformatf("flow %0d holds at most %0d slots, room flag low", flow, flow_high[flow]));
      if ((flow_low[flow] - COUNT_LAG + maxc + 4 > level) && host.flow_room[flow])
        fail($sformatf("flow %0d holds at least %0d slots, room flag high", flow, flow_low[flow]));
      flag_checked++;
    end

    // Class limit flags
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      int limit_low;
      int limit_high;
      if (!cfg.ing_admit_enable) begin
        if (!host.class_room[tclass]) fail("class room flag low with the limits off");
        continue;
      end
      limit_low  = scaled_limit(free_low - COUNT_LAG, int'(cfg.ing_class_shift), tclass);
      limit_high = scaled_limit(free_high + COUNT_LAG, int'(cfg.ing_class_shift), tclass);
      if ((class_high[tclass] + COUNT_LAG + maxc + 4 <= limit_low) && !host.class_room[tclass])
        fail($sformatf("class %0d holds at most %0d slots under %0d, room flag low", tclass,
                       class_high[tclass], limit_low));
      if ((class_low[tclass] - COUNT_LAG + maxc + 4 > limit_high) && host.class_room[tclass])
        fail($sformatf("class %0d holds at least %0d slots over %0d, room flag high", tclass,
                       class_low[tclass], limit_high));
    end

    // Spare never reaches into the lossless reserve
    reserved = int'(cfg.ing_reserve);
    if ((host.lossy_spare != '0) && (int'(host.lossy_spare) > free_high - reserved))
      fail($sformatf("lossy spare %0d with at most %0d free slots and %0d reserved",
                     host.lossy_spare, free_high, reserved));
  endtask

  // Enqueue events follow the good packets in order
  task automatic check_enqueue();
    packet_t packet;
    enqueue_events++;
    if (appended.size() == 0) begin
      fail("enqueue event with no packet");
      return;
    end
    packet = appended.pop_front();
    if (packet.refusal != 0) fail($sformatf("packet %0d refused at its first cell was queued", packet.id));
    if (!packet.multicast && unreachable.flush[packet.adapter])
      fail($sformatf("packet %0d to flushed adapter %0d was queued", packet.id, packet.adapter));
    check_admission(packet, 0);
    add_occupancy(packet, 1);
    packet.submitted = cycle;
    model[packet.queue].push_back(packet);
    if (!in_service.exists(packet.queue) && !(packet.queue inside {ready_queues}))
      ready_queues.push_back(packet.queue);
    if ((int'(enqueue.queue_id) != packet.queue) || (int'(enqueue.bytes) != packet.bytes) ||
        (int'(enqueue.cells) != packet.cells) || (int'(enqueue.dst_adapter) != packet.adapter) ||
        (int'(enqueue.dst_lane) != packet.dst_lane))
      fail($sformatf(
           "enqueue event of packet %0d: queue %0d bytes %0d cells %0d",
           packet.id,
           enqueue.queue_id,
           enqueue.bytes,
           enqueue.cells
           ));
  endtask

  // One cycle of the testbench, driven at the falling edge and checked before the rising edge
  task automatic step();
    @(negedge clk);
    if (service.valid && request_taken) service.valid = 1'b0;
    request_taken = 1'b0;
    drive_host();
    drive_service();
    drive_mc_pause();
    cells.ready = chance(ready_percent);
    topup.valid = 1'b0;
    #1;
    check_paused_start();
    if (service.valid && service.ready) begin
      take_request();
      request_taken = 1'b1;
    end
    apply_topup();
    if (dut.u_dequeue.ends) ends_unreported++;
    drive_topup();
    pops_total += int'(host.free_pop[0]) + int'(host.free_pop[1]);
    if (events.drop_voq_limit || events.drop_class_limit || events.drop_headroom) check_refusal();
    if (events.packet_flushed) flushed_events++;
    if (dut.refused_flush) check_flush_refusal();
    if (enqueue.valid) check_enqueue();
    if (service_done.valid) check_done();
    if (cells.valid && cells.ready) check_cell();
    if (events.packet_enqueued) enqueued_events++;
    if (events.packet_discarded) discarded_events++;
    check_pause();
    if (dut.shared_pause) cover_shared_pause++;
    check_flags();
  endtask

  // Flip class pauses now and then, and lift them all once nothing more is sent
  task automatic drive_mc_pause();
    if (!pause_toggling) return;
    if (draining && (packets_to_send == 0) && lanes_idle()) mc_pause = '0;
    else if (chance(2)) mc_pause[random_range(0, NUM_MCQS - 1)] ^= 1'b1;
    foreach (mc_pause[tclass]) if (mc_pause[tclass]) paused_last[tclass] = cycle;
  endtask

  // The engine starts no packet of a multicast class in a cycle in which its pause is high
  task automatic check_paused_start();
    logic [IQUEUE_W-1:0] queue;
    queue = dut.u_dequeue.act.queue_id;
    if (dut.u_dequeue.do_start && queue[IQUEUE_W-1] && mc_pause[queue[CLASS_W-1:0]]) begin
      paused_starts++;
      fail($sformatf("multicast queue %0d started a packet while class %0d was paused", queue,
                     queue[CLASS_W-1:0]));
    end
  endtask

  function automatic int queued_packets();
    int total = 0;
    foreach (model[queue]) total += model[queue].size();
    return total;
  endfunction


  // Serve everything that is queued
  task automatic drain(string name);
    int guard = 0;
    send_percent = 90;
    draining = 1'b1;
    while (((packets_to_send > 0) || !lanes_idle() || (queued_packets() > 0) || (services.size() > 0) ||
            service.valid || (appended.size() > 0)) && (guard < 400000)) begin
      step();
      guard++;
    end
    if (guard >= 400000) begin
      fail($sformatf(
           "%s did not drain: %0d packets, %0d services", name, queued_packets(), services.size()));
      foreach (services[index])
      $display(
          "[tb_ibm] waiting service for queue %0d budget %0d max %0d",
          services[index].queue,
          services[index].budget,
          services[index].max_packets
      );
    end
    repeat (20) step();
    draining = 1'b0;
  endtask

  task automatic finish_phase(string name);
    $fflush;
    if (phase_errors == 0) begin
      passed++;
      $display("[tb_ibm] %s: pass", name);
    end else begin
      $display("[tb_ibm] %s: %0d errors", name, phase_errors);
    end
    phase_errors = 0;
  endtask

  // Mixed traffic over a few queues
  task automatic run_mixed(string name, cell_size_e size, int count);
    cfg.cell_size   = size;
    cell_size_bytes = int'(cell_bytes(size));
    queue_set.delete();
    for (int index = 0; index < 6; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    queue_set.push_back(NUM_VOQS + random_range(0, NUM_MCQS - 1));
    queue_set.push_back(queue_set[0] ^ 1);
    single_cell = 1'b0;
    send_percent = 90;
    request_percent = 80;
    ready_percent = 75;
    drop_percent = 10;
    burst_max = 8;
    packets_to_send = count;
    $display("[tb_ibm] %s: %0d packets of up to %0d bytes, %0d-byte cells", name, count, max_bytes,
             cell_size_bytes);
    drain(name);
    finish_phase(name);
  endtask

  // Packets toward flushed adapters are dropped whole, lossless included: queued ones when
  // their service reaches them, new ones at their append
  task automatic run_flush();
    cfg.cell_size = CELL_SIZE_128;
    cell_size_bytes = 128;
    cfg.lossless = 8'h0f;
    queue_set.delete();
    for (int index = 0; index < 12; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    queue_set.push_back(NUM_VOQS + random_range(0, NUM_MCQS - 1));
    single_cell = 1'b0;
    send_percent = 100;
    request_percent = 0;
    drop_percent = 0;
    packets_to_send = 400;
    $display("[tb_ibm] flush: 400 packets queued, then half the adapters flushed");
    while ((packets_to_send > 0) || !lanes_idle() || (appended.size() > 0)) step();
    repeat (10) step();
    for (int adapter = 0; adapter < NUM_ADAPTERS; adapter++) unreachable.flush[adapter] = chance(50);
    repeat (4) step();
    request_percent = 40;
    ready_percent = 80;
    burst_max = 8;
    packets_to_send = 1000;
    bounded_only = 1'b1;
    drain("flush");
    bounded_only = 1'b0;
    $display("[tb_ibm] flush: %0d queued packets dropped by their services, %0d at the append",
             flush_dropped, refused_count[4]);
    if ((flush_dropped == 0) || (refused_count[4] == 0)) fail("a flush case was never reached");
    if (flushed_events != flush_dropped + refused_count[4])
      fail($sformatf("%0d flush events for %0d dropped packets", flushed_events,
                     flush_dropped + refused_count[4]));
    unreachable.flush = '0;
    repeat (40) step();
    cfg.lossless = '0;
    finish_phase("flush");
  endtask

  // Queued one-cell packets toward flushed adapters are dropped at one per cycle while new ones
  // to the same adapters are refused at their append, so the two flush drops meet in most cycles
  // and every one must still be counted
  task automatic run_flush_rate();
    int events_before;
    int dropped_before;
    int refused_before;
    int both_cycles;
    int guard;
    cfg.cell_size = CELL_SIZE_128;
    cell_size_bytes = 128;
    queue_set.delete();
    for (int index = 0; index < 8; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    single_cell = 1'b1;
    send_percent = 100;
    request_percent = 0;
    ready_percent = 100;
    drop_percent = 0;
    packets_to_send = 1500;
    $display("[tb_ibm] flush rate: 1500 one-cell packets queued, then every adapter flushed");
    while ((packets_to_send > 0) || !lanes_idle() || (appended.size() > 0)) step();
    repeat (10) step();

    // Drain the flushed queues with full budgets while the host goes on sending to them
    events_before = flushed_events;
    dropped_before = flush_dropped;
    refused_before = refused_count[4];
    both_cycles = 0;
    unreachable.flush = '1;
    repeat (4) step();
    request_percent = 100;
    full_budget = 1'b1;
    burst_max = 255;
    packets_to_send = 3000;
    send_percent = 100;
    while ((packets_to_send > 0) || (queued_packets() > 0)) begin
      step();
      if (dut.refused_flush && dut.flush_drop) both_cycles++;
    end
    full_budget = 1'b0;
    drain("flush rate");

    // Wait for the events still owed
    guard = 0;
    while ((dut.flushed_owed != '0) && (guard < 20000)) begin
      step();
      guard++;
    end
    repeat (4) step();
    $display("[tb_ibm] flush rate: %0d packets dropped by services, %0d at the append, %0d cycles with both, %0d events",
             flush_dropped - dropped_before, refused_count[4] - refused_before, both_cycles,
             flushed_events - events_before);
    if (both_cycles < 100) fail($sformatf("flush rate: only %0d cycles with both flush drops", both_cycles));
    if (flushed_events - events_before != flush_dropped - dropped_before + refused_count[4] - refused_before)
      fail($sformatf("flush rate: %0d flush events for %0d dropped packets", flushed_events - events_before,
                     flush_dropped - dropped_before + refused_count[4] - refused_before));
    unreachable.flush = '0;
    single_cell = 1'b0;
    repeat (40) step();
    finish_phase("flush rate");
  endtask

  // One-cell packets at one per cycle, measured on the output
  task automatic run_rate(string name, int queues, int burst, int minimum_permille);
    longint start_cells;
    longint start_cycle;
    int permille;
    cfg.cell_size   = CELL_SIZE_128;
    cell_size_bytes = 128;
    queue_set.delete();
    for (int index = 0; index < queues; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    single_cell = 1'b1;
    send_percent = 100;
    request_percent = 100;
    ready_percent = 100;
    drop_percent = 0;
    burst_max = burst;
    full_budget = 1'b1;
    packets_to_send = 6000;
    repeat (500) step();
    start_cells = cells_out;
    start_cycle = cycle;
    repeat (4000) step();
    permille = int'((cells_out - start_cells) * 1000 / (cycle - start_cycle));
    $display("[tb_ibm] %s: %0d cells per 1000 cycles", name, permille);
    if (permille < minimum_permille)
      fail($sformatf("%s rate %0d below %0d", name, permille, minimum_permille));
    full_budget = 1'b0;
    drain(name);
    finish_phase(name);
  endtask

  // Admission with no service, so that every occupancy is exact, then a drain
  task automatic run_admission(string name, bit enable, logic [NUM_CLASSES-1:0] lossless, int count);
    cfg.cell_size = CELL_SIZE_192;
    cell_size_bytes = 192;
    cfg.lossless = lossless;
    cfg.ing_admit_enable = enable;
    cfg.ing_voq_shift = 4'(random_range(0, 3));
    cfg.ing_class_shift = 4'(random_range(0, 2));
    // Keep the queue limit below the class limit in the first phase, because a queue cannot
    // pass a limit that its class reaches first
    if (enable && (lossless == '0) && (cfg.ing_voq_shift <= cfg.ing_class_shift))
      cfg.ing_voq_shift = cfg.ing_class_shift + 1'b1;
    cfg.ing_admit_minimum = ICOUNT_W'(random_range(0, 200));
    cfg.ing_class_scale = 16'(random_word());
    cfg.ing_xoff_level = ICOUNT_W'(random_range(160, 500));
    cfg.ing_xon_level = cfg.ing_xoff_level - ICOUNT_W'(random_range(50, 150));
    cfg.ing_headroom = ICOUNT_W'(random_range(60, 200));
    queue_set.delete();
    for (int index = 0; index < 12; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    single_cell = 1'b0;
    send_percent = 100;
    request_percent = 0;
    drop_percent = 5;
    packets_to_send = count;
    check_admit = 1'b1;
    foreach (end_held[flow]) begin
      end_held[flow] = 0;
      end_dropped[flow] = 0;
      recent_dropped[flow] = 0;
      recent_until[flow] = 0;
      peak_held[flow] = 0;
      pause_due[flow] = 1'b0;
      pause_due_next[flow] = 1'b0;
    end
    pause_timed = 1'b1;
    $display("[tb_ibm] %s: voq shift %0d, class shift %0d, minimum %0d, class scale %h, xoff %0d, xon %0d, headroom %0d, lossless %b",
             name, cfg.ing_voq_shift, cfg.ing_class_shift, cfg.ing_admit_minimum, cfg.ing_class_scale,
             cfg.ing_xoff_level, cfg.ing_xon_level, cfg.ing_headroom, cfg.lossless);
    while ((packets_to_send > 0) || !lanes_idle() || (appended.size() > 0)) step();
    repeat (10) step();

    // Pause stands exactly where a lossless flow passed XOFF, since nothing left yet, or
    // where a dropped packet took it past XOFF for a moment and it has not fallen to XON
    for (int flow = 0; flow < NUM_LANES * NUM_CLASSES; flow++) begin
      bit expected;
      bit allowed;
      expected = cfg.lossless[flow%NUM_CLASSES] && (flow_occupancy[flow] > int'(cfg.ing_xoff_level));
      allowed = expected || (cfg.lossless[flow%NUM_CLASSES] && (peak_held[flow] > int'(cfg.ing_xoff_level)) &&
                             (flow_occupancy[flow] > int'(cfg.ing_xon_level)));
      if ((pause_out[flow] && !allowed) || (!pause_out[flow] && expected))
        fail($sformatf("pause of flow %0d is %0d at %0d slots", flow, pause_out[flow], flow_occupancy[flow]));
      if (expected) cover_paused++;
    end
    check_admit = 1'b0;
    pause_timed = 1'b0;
    request_percent = 90;
    ready_percent = 80;
    drain(name);
    if (pause_out != '0) fail("pause left on after the drain");
    $display("[tb_ibm] %s: so far %0d decisions checked, %0d near a limit, refused %0d by queue, %0d by class, %0d by headroom",
             name, admit_checked, admit_ambiguous, refused_count[1], refused_count[2], refused_count[3]);
    cfg.lossless = '0;
    cfg.ing_admit_enable = 1'b0;
    finish_phase(name);
  endtask

  // Lossy flood with no service beside lossless flows that stop at pause: no lossless
  // packet may find the buffer full. The host may finish the packets it has started, up to
  // one per lane of 48 cells, which the reserve covers.
  task automatic run_reservation();
    cfg.cell_size = CELL_SIZE_192;
    cell_size_bytes = 192;
    cfg.num_classes = 4'd8;
    cfg.breakout = 7'h7f;
    cfg.lane_enable = '1;
    cfg.lossless = 8'h5a;
    cfg.ing_admit_enable = 1'b0;
    cfg.ing_xoff_level = ICOUNT_W'(random_range(1500, 2500));
    cfg.ing_xon_level = cfg.ing_xoff_level - ICOUNT_W'(50);
    cfg.ing_headroom = ICOUNT_W'(random_range(110, 150));
    cfg.ing_reserve = ICOUNT_W'(random_range(500, 700));
    cfg.ing_shared_xoff = cfg.ing_reserve + ICOUNT_W'(random_range(400, 800));
    cfg.ing_shared_xon = cfg.ing_shared_xoff + ICOUNT_W'(400);
    queue_set.delete();
    for (int index = 0; index < 16; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    single_cell = 1'b0;
    send_percent = 100;
    request_percent = 0;
    drop_percent = 5;
    honor_pause = 1'b1;
    packets_to_send = 100000;
    lossless_no_buffer = 0;
    $display("[tb_ibm] lossless reservation: reserve %0d, shared xoff %0d, xon %0d, lossless %b, 8 ports",
             cfg.ing_reserve, cfg.ing_shared_xoff, cfg.ing_shared_xon, cfg.lossless);
    repeat (30000) step();
    packets_to_send = 0;
    while (!lanes_idle() || (appended.size() > 0)) step();
    repeat (10) step();
    $display("[tb_ibm] lossless reservation: lossy cells stopped %0d, lossless packets out of buffer %0d, refused by headroom %0d",
             cover_lossy_stopped, lossless_no_buffer, refused_count[3]);
    if (cover_lossy_stopped == 0) fail("the lossy flood never met the reservation");
    if (lossless_no_buffer != 0) fail("a lossless packet found the buffer full");
    if (cover_shared_pause == 0) fail("the shared pause never rose");
    honor_pause = 1'b0;
    request_percent = 90;
    ready_percent = 80;
    drain("lossless reservation");
    if (pause_out != '0) fail("pause left on after the drain");
    cfg.lossless = '0;
    cfg.lane_enable = '0;
    cfg.breakout = '0;
    cfg.ing_reserve = '0;
    cfg.ing_shared_xoff = '0;
    cfg.ing_shared_xon = '0;
    finish_phase("lossless reservation");
  endtask

  // Reset under traffic for some edges, then traffic from the first cycle after reset
  task automatic run_reset(int edges);
    longint released;
    string  name;
    name = $sformatf("reset of %0d edges under traffic", edges);
    cfg.cell_size   = CELL_SIZE_192;
    cell_size_bytes = 192;
    queue_set.delete();
    for (int index = 0; index < 8; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    single_cell = 1'b0;
    send_percent = 90;
    request_percent = 80;
    ready_percent = 70;
    drop_percent = 10;
    packets_to_send = 100000;
    $display("[tb_ibm] %s", name);
    repeat (3000) step();
    @(negedge clk);
    rst_n = 1'b0;
    service.valid = 1'b0;
    clear_host();
    model.delete();
    ready_queues.delete();
    in_service.delete();
    services.delete();
    ends_unreported = 0;
    topup.valid = 1'b0;
    topup_sent = 1'b0;
    appended.delete();
    voq_occupancy.delete();
    class_occupancy = '{default: 0};
    flow_occupancy = '{default: 0};
    discard_cells_at.delete();
    discard_cycle_at.delete();
    discard_flow_at.delete();
    flow_pops = '{default: 0};
    flow_delivered = '{default: 0};
    flow_discarded = '{default: 0};
    flow_settled = '{default: 0};
    lossy_reserve = 0;
    lossy_room = 1'b0;
    delivered_total = 0;
    pops_total = 0;
    discard_cells_total = 0;
    settled_discards = 0;
    request_taken = 1'b0;
    foreach (lanes[lane]) lanes[lane].busy = 1'b0;
    repeat (edges) @(negedge clk);
    rst_n = 1'b1;
    released = cycle;

    // Offer a request and packets in the first cycle after reset
    packets_to_send = 1500;
    request_percent = 100;
    while (!init_done) begin
      step();
      if ((services.size() > 0) && !init_done) fail("request taken before the free list was ready");
    end
    $display("[tb_ibm] initialized %0d cycles after reset", cycle - released);
    if (cycle - released > INIT_CYCLES) fail("initialization longer than INIT_CYCLES");
    request_percent = 80;
    drain(name);
    finish_phase(name);
  endtask

  // Random multicast class pauses beside unicast traffic. A request that the engine already holds
  // must start no packet of its class while the pause lasts, and the paused queues drain once
  // the pauses are lifted.
  task automatic run_mc_pause();
    cfg.cell_size   = CELL_SIZE_128;
    cell_size_bytes = 128;
    queue_set.delete();
    for (int index = 0; index < 4; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    for (int tclass = 0; tclass < NUM_MCQS; tclass++) queue_set.push_back(NUM_VOQS + tclass);
    single_cell = 1'b0;
    send_percent = 90;
    request_percent = 80;
    ready_percent = 75;
    drop_percent = 0;
    burst_max = 8;
    packets_to_send = 4000;
    paused_starts = 0;
    cover_pause_cut = 0;
    cover_pause_empty = 0;
    pause_toggling = 1'b1;
    $display("[tb_ibm] multicast pause: 4000 packets over four VOQs and eight multicast queues");
    drain("multicast pause");
    pause_toggling = 1'b0;
    mc_pause = '0;
    $display("[tb_ibm] multicast pause: %0d services cut short, %0d with no packet, %0d starts while paused",
             cover_pause_cut, cover_pause_empty, paused_starts);
    if ((cover_pause_cut == 0) || (cover_pause_empty == 0)) fail("a multicast pause case was never reached");
    finish_phase("multicast pause");
  endtask

  // Fill the buffer with no service, then drain it
  task automatic run_exhaustion();
    int guard = 0;
    cfg.cell_size   = CELL_SIZE_256;
    cell_size_bytes = 256;
    queue_set.delete();
    for (int index = 0; index < 16; index++) queue_set.push_back(random_range(0, NUM_VOQS - 1));
    single_cell = 1'b0;
    send_percent = 100;
    request_percent = 0;
    drop_percent = 5;
    packets_to_send = 100000;

    // Lossless classes with no enabled port and no reachable headroom limit, so that the
    // reservation keeps nothing back and the free list itself runs dry
    cfg.lossless = '1;
    cfg.ing_xoff_level = '1;
    $display("[tb_ibm] exhaustion: filling the buffer with no service");
    while ((cover_no_buffer < 20) && (guard < 200000)) begin
      step();
      guard++;
    end
    if (cover_no_buffer < 20) fail("free list never ran out");
    repeat (3) step();
    $display("[tb_ibm] exhaustion: occupancy %0d slots", occupancy);
    if (int'(occupancy) < ING_SLOTS - 2) fail($sformatf("occupancy %0d at full buffer", occupancy));
    packets_to_send = 200;
    repeat (200) step();
    request_percent = 90;
    ready_percent   = 60;
    drain("exhaustion");
    cfg.lossless = '0;
    cfg.ing_xoff_level = '0;
    finish_phase("exhaustion");
  endtask

  // Every slot must be back on the free list, each once
  task automatic check_free_list();
    bit seen[ING_SLOTS];
    int count = 0;
    int idle = 0;
    clear_host();
    repeat (4) @(negedge clk);
    if (occupancy != '0) fail($sformatf("occupancy %0d with every slot free", occupancy));
    while (idle < 20) begin
      @(negedge clk);
      host.free_pop = host.free_valid;
      if (host.free_valid != '0) idle = 0;
      else idle++;
      for (int index = 0; index < 2; index++) begin
        if (host.free_valid[index]) begin
          if (seen[host.free_slot[index]])
            fail($sformatf("slot %0d on the free list twice", host.free_slot[index]));
          seen[host.free_slot[index]] = 1'b1;
          count++;
        end
      end
    end
    @(negedge clk);
    host.free_pop = '0;
    $display("[tb_ibm] free list holds %0d slots", count);
    if (count != ING_SLOTS) fail($sformatf("free list holds %0d slots", count));
    finish_phase("free list complete");
  endtask

  // Allocator against a slot model: offers stay out of the excluded sub-bank, and an
  // offer is missing only when no other sub-bank holds a slot freed two cycles ago
  bit     ref_free[ING_SLOTS];
  longint ref_freed_at[ING_SLOTS];
  int     ref_owned[$];
  int     alloc_errors = 0;

  function automatic int subbank_number(int slot);
    return slot / 256;
  endfunction

  task automatic alloc_fail(string message);
    alloc_errors++;
    fail(message);
  endtask

  // Check the offers of this cycle, then pop and free as asked
  task automatic alloc_cycle(bit exclude, int excluded, int pops, int frees);
    bit banks[64];
    int ready_banks;
    int free_total;
    @(negedge clk);
    alloc_exclude_valid   = exclude;
    alloc_exclude_subbank = 6'(excluded);
    alloc_release_valid   = 1'b0;
    alloc_discard_valid   = 1'b0;
    alloc_free_pop        = '0;
    #1;
    ready_banks = 0;
    free_total  = 0;
    foreach (ref_free[slot]) begin
      if (!ref_free[slot]) continue;
      free_total++;
      if ((ref_freed_at[slot] <= cycle - 2) && !(exclude && (subbank_number(slot) == excluded)) &&
          !banks[subbank_number(slot)]) begin
        banks[subbank_number(slot)] = 1'b1;
        ready_banks++;
      end
    end
    if (int'(alloc_free_count) != free_total)
      alloc_fail($sformatf("free count %0d, model %0d", alloc_free_count, free_total));
    if (alloc_free_valid[0] != (ready_banks >= 1) || alloc_free_valid[1] != (ready_banks >= 2))
      alloc_fail($sformatf("offers %b with %0d ready sub-banks", alloc_free_valid, ready_banks));
    for (int index = 0; index < 2; index++) begin
      if (!alloc_free_valid[index]) continue;
      if (!ref_free[alloc_free_slot[index]])
        alloc_fail($sformatf("offer of slot %0d that is not free", alloc_free_slot[index]));
      if (exclude && (subbank_number(int'(alloc_free_slot[index])) == excluded))
        alloc_fail($sformatf("offer of slot %0d in the excluded sub-bank", alloc_free_slot[index]));
    end
    if (alloc_free_valid[1] &&
        (subbank_number(int'(alloc_free_slot[0])) == subbank_number(int'(alloc_free_slot[1]))))
      alloc_fail("two offers in one sub-bank");

    // Take offers
    for (int index = 0; index < pops; index++) begin
      if (!alloc_free_valid[index]) break;
      alloc_free_pop[index] = 1'b1;
      ref_free[alloc_free_slot[index]] = 1'b0;
      ref_owned.push_back(int'(alloc_free_slot[index]));
    end

    // Hand owned slots back on both ports
    if ((frees >= 1) && (ref_owned.size() > 2)) begin
      int pick;
      pick = random_range(0, ref_owned.size() - 3);
      alloc_release_valid = 1'b1;
      alloc_release_slot  = ISLOT_W'(ref_owned[pick]);
      ref_free[ref_owned[pick]] = 1'b1;
      ref_freed_at[ref_owned[pick]] = cycle;
      ref_owned.delete(pick);
    end
    if ((frees >= 2) && (ref_owned.size() > 2)) begin
      int pick;
      pick = random_range(0, ref_owned.size() - 3);
      alloc_discard_valid = 1'b1;
      alloc_discard_slot  = ISLOT_W'(ref_owned[pick]);
      ref_free[ref_owned[pick]] = 1'b1;
      ref_freed_at[ref_owned[pick]] = cycle;
      ref_owned.delete(pick);
    end
  endtask

  // Free one chosen owned slot
  task automatic alloc_free_slot_now(int slot);
    @(negedge clk);
    alloc_free_pop      = '0;
    alloc_discard_valid = 1'b0;
    alloc_release_valid = 1'b1;
    alloc_release_slot  = ISLOT_W'(slot);
    ref_free[slot]      = 1'b1;
    ref_freed_at[slot]  = cycle;
    foreach (ref_owned[index]) begin
      if (ref_owned[index] == slot) begin
        ref_owned.delete(index);
        break;
      end
    end
  endtask

  task automatic run_allocator();
    int guard;
    int read_bank;
    int other_bank;
    $display("[tb_ibm] allocator: empty the buffer, then free slots in the read sub-bank only");
    foreach (ref_free[slot]) begin
      ref_free[slot] = 1'b1;
      ref_freed_at[slot] = -10;
    end
    repeat (3) alloc_cycle(1'b0, 0, 0, 0);

    // Take every slot, with the read sub-bank moving
    guard = 0;
    while ((alloc_free_valid != '0) || (guard < 4)) begin
      alloc_cycle(chance(50), random_range(0, 63), 2, 0);
      guard++;
      if (guard > 20000) break;
    end
    alloc_cycle(1'b0, 0, 0, 0);
    if (alloc_free_count != '0) alloc_fail("slots left after taking every offer");

    // Free three slots of one sub-bank and read that sub-bank
    read_bank  = random_range(0, 63);
    other_bank = (read_bank + random_range(1, 63)) % 64;
    for (int count = 0; count < 3; count++) begin
      foreach (ref_owned[index]) begin
        if (subbank_number(ref_owned[index]) == read_bank) begin
          alloc_free_slot_now(ref_owned[index]);
          break;
        end
      end
    end
    repeat (4) alloc_cycle(1'b1, read_bank, 0, 0);
    if (alloc_free_valid != '0) alloc_fail("offer while the only free slots are in the read sub-bank");
    alloc_cycle(1'b0, read_bank, 0, 0);
    if (alloc_free_valid != 2'b01) alloc_fail("no single offer once the sub-bank is not read");

    // One slot elsewhere: one offer under the read, none for a second cell
    foreach (ref_owned[index]) begin
      if (subbank_number(ref_owned[index]) == other_bank) begin
        alloc_free_slot_now(ref_owned[index]);
        break;
      end
    end
    repeat (3) alloc_cycle(1'b1, read_bank, 0, 0);
    if ((alloc_free_valid != 2'b01) || (subbank_number(int'(alloc_free_slot[0])) != other_bank))
      alloc_fail("the slot outside the read sub-bank is not offered alone");
    alloc_cycle(1'b0, read_bank, 0, 0);
    if (alloc_free_valid != 2'b11) alloc_fail("two sub-banks with free slots give no two offers");
    alloc_cycle(1'b1, read_bank, 1, 0);
    repeat (3) alloc_cycle(1'b1, read_bank, 2, 0);
    if (alloc_free_valid != '0) alloc_fail("offer after the last slot outside the read sub-bank went");
    repeat (3) alloc_cycle(1'b0, read_bank, 2, 0);

    // Random traffic near full and then from empty
    $display("[tb_ibm] allocator: random pops and frees with a moving read sub-bank");
    read_bank = random_range(0, 63);
    for (int step_count = 0; step_count < 30000; step_count++) begin
      if (chance(20)) read_bank = random_range(0, 63);
      alloc_cycle(chance(80), read_bank, random_range(0, 2),
                  (step_count < 20000) ? random_range(0, 2) : 2);
    end

    // Give everything back
    while (ref_owned.size() > 0) alloc_free_slot_now(ref_owned[0]);
    repeat (4) alloc_cycle(1'b0, 0, 0, 0);
    if (int'(alloc_free_count) != ING_SLOTS) alloc_fail("slots lost by the allocator");
    $display("[tb_ibm] allocator: %0d errors", alloc_errors);
    finish_phase("allocator at full buffer");
  endtask

  initial begin
    alloc_release_valid = 1'b0;
    alloc_release_slot  = '0;
    alloc_discard_valid = 1'b0;
    alloc_discard_slot  = '0;
    alloc_exclude_valid = 1'b0;
    alloc_exclude_subbank = '0;
    alloc_free_pop = '0;
    cfg = '0;
    cfg.num_classes = 4'd8;
    cfg.max_packet = PKT_LEN_W'(MAX_PACKET);
    staged = '{default: '0};
    clear_host();
    service.valid = 1'b0;
    service.queue_id = '0;
    service.budget = '0;
    service.max_packets = '0;
    unreachable.flush = '0;
    mc_pause = '0;
    topup.valid = 1'b0;
    topup.queue_id = '0;
    topup.bytes = '0;
    topup.cells = '0;
    cells.ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("[tb_ibm] reset released, waiting for the free list");
    while (!init_done) @(negedge clk);
    $display("[tb_ibm] initialized after %0d cycles", cycle);
    if (cycle > INIT_CYCLES) fail("initialization longer than INIT_CYCLES");
    cfg.run = 1'b1;

    run_allocator();
    run_mixed("mixed 128", CELL_SIZE_128, 3000);
    topup_percent = 20;
    run_mixed("mixed 192, credit top-ups", CELL_SIZE_192, 3000);
    topup_percent = 0;
    run_flush();
    run_mixed("mixed 256", CELL_SIZE_256, 3000);
    run_rate("one queue at one cell per cycle", 1, 255, 995);
    run_rate("many queues at one cell per cycle", 4096, 1, 950);
    run_rate("two queues at one cell per cycle", 2, 255, 950);
    run_exhaustion();
    run_admission("lossy limits", 1'b1, 8'h00, 4000);
    run_admission("lossless headroom beside lossy limits", 1'b1, 8'h5a, 4000);
    run_admission("lossless headroom alone", 1'b0, 8'hff, 3000);
    run_reservation();
    if ((refused_count[1] == 0) || (refused_count[2] == 0) || (refused_count[3] == 0) || (cover_paused == 0))
      fail("an admission rule was never used");
    $display("[tb_ibm] pause rose in the cycle after %0d packet ends that passed XOFF", cover_pause_timed);
    if (cover_pause_timed == 0) fail("no packet end took a flow past XOFF");
    finish_phase("admission rules reached");

    // Coverage of the cases the plan names
    $display(
        "[tb_ibm] cover: same queue enqueue and dequeue %0d, back-to-back starts %0d, no buffer %0d",
        cover_same_queue, cover_back_to_back, cover_no_buffer);
    $display("[tb_ibm] cover: dropped chains %0d, first-of-sublist appends %0d, linked appends %0d",
             cover_discarded, cover_to_first, cover_linked);
    if ((cover_same_queue == 0) || (cover_back_to_back == 0) || (cover_no_buffer == 0) ||
        (cover_discarded == 0) || (cover_to_first == 0) || (cover_linked == 0))
      fail("a cover point was never reached");
    if (enqueue_events != cover_to_first + cover_linked) fail("enqueue events differ from appends");
    if (enqueued_events != enqueue_events) fail("packet_enqueued events differ from appends");
    if (discarded_events != cover_discarded)
      fail($sformatf(
           "%0d packet_discarded events for %0d dropped packets", discarded_events, cover_discarded
           ));
    for (int size = 0; size < 3; size++) begin
      $display("[tb_ibm] cover, %0d-byte cells: write with read %0d, two writes with read %0d, %s %0d, %s %0d",
               int'(cell_bytes(cell_size_e'(size))), cover_write_read[size], cover_two_writes_read[size],
               "offers steered off the read", cover_steered[size], "cell link, packet link and read",
               cover_links_read[size]);
      if ((cover_write_read[size] == 0) || (cover_two_writes_read[size] == 0) ||
          (cover_steered[size] == 0) || (cover_links_read[size] == 0))
        fail($sformatf("a buffer collision case was never reached with %0d-byte cells",
                       int'(cell_bytes(cell_size_e'(size)))));
    end
    $display("[tb_ibm] cover: two cells completed in one host step %0d", cover_double);
    $display("[tb_ibm] cover: requests for a queue in service %0d, services started on their own queue %0d, top-ups %0d",
             cover_follow_requests, cover_follow_on, cover_topups);
    $display("[tb_ibm] cover: refused at the first cell for the reservation %0d, class limit %0d, headroom %0d",
             cover_lossy_stopped, cover_early[1], cover_early[2]);
    if ((cover_follow_requests == 0) || (cover_follow_on == 0) || (cover_topups == 0) ||
        (cover_lossy_stopped == 0) || (cover_early[1] == 0) || (cover_early[2] == 0))
      fail("a service or admission case was never reached");
    finish_phase("cover points");

    run_reset(3);
    run_reset(1);
    run_mc_pause();
    run_flush_rate();

    check_free_list();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

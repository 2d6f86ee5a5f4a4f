// Egress output queue and port scheduler testbench

`timescale 1ns / 1ps

module tb_eoq;
  import bvx_pkg::*;

  localparam int unsigned MAX_OPEN = 48;
  localparam int unsigned CYCLE_LIMIT = 3_000_000;

  // Cycles from an enqueue to its lane's busy bit, through the packet count and the busy register
  localparam int unsigned BUSY_LATENCY = 2;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  config_t cfg;

  bvx_link_rx_if link_rx[NUM_LINKS] (
    .clk  (clk),
    .rst_n(rst_n)
  );
  bvx_ecell_if cells (
    .clk  (clk),
    .rst_n(rst_n)
  );
  bvx_epacket_if packets (
    .clk  (clk),
    .rst_n(rst_n)
  );
  bvx_egress_status_if status (
    .clk  (clk),
    .rst_n(rst_n)
  );
  bvx_eq_read_if queue_read (
    .clk  (clk),
    .rst_n(rst_n)
  );
  bvx_table_if #(
    .ADDR_W(MCGROUP_W),
    .DATA_W(NUM_LANES)
  ) mc_lane_table (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic                         init_done;
  logic        [NUM_CLASSES-1:0] mc_congested;
  eoq_events_t                  eoq_events;
  eps_events_t                  eps_events;
  logic                         tvalid;
  logic                         tready;
  logic        [    HOST_W-1:0] tdata;
  logic        [HOST_BYTES-1:0] tkeep;
  logic                         tlast;
  logic        [    LANE_W-1:0] tdest;
  logic        [HTX_USER_W-1:0] tuser;
  logic        [   PAUSE_W-1:0] pause_in;
  logic        [ NUM_LANES-1:0] lanes_busy;

  bvx_eoq u_eoq (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .link_rx(link_rx),
    .cells(cells),
    .packets(packets),
    .status(status),
    .host(queue_read),
    .mc_lane_table(mc_lane_table),
    .init_done(init_done),
    .mc_congested(mc_congested),
    .events(eoq_events)
  );

  bvx_eps u_eps (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .queues(queue_read),
    .tvalid(tvalid),
    .tready(tready),
    .tdata(tdata),
    .tkeep(tkeep),
    .tlast(tlast),
    .tdest(tdest),
    .tuser(tuser),
    .pause_in(pause_in),
    .events(eps_events),
    .lanes_busy(lanes_busy)
  );

  // Link receive buffer drivers
  logic                      link_valid [NUM_LINKS];
  cell_header_t              link_header[NUM_LINKS];
  logic         [SLOT_W-1:0] link_data  [NUM_LINKS];
  logic                      link_ready [NUM_LINKS];

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign link_rx[link].cell_valid = link_valid[link];
    assign link_rx[link].header     = link_header[link];
    assign link_rx[link].data       = link_data[link];
    assign link_ready[link]         = link_rx[link].cell_ready;
  end

  // Reassembly side drivers
  logic                            ecell_ready;
  logic                            chain_link_valid;
  logic           [   ESLOT_W-1:0] chain_link_from;
  logic           [   ESLOT_W-1:0] chain_link_to;
  logic                            enqueue_valid;
  egress_packet_t                  enqueue_packet;
  logic                            drop_valid;
  logic           [   ESLOT_W-1:0] drop_head;
  logic           [CELL_INDEX_W:0] drop_cells;

  assign cells.ready          = ecell_ready;
  assign packets.link_valid   = chain_link_valid;
  assign packets.link_from    = chain_link_from;
  assign packets.link_to      = chain_link_to;
  assign packets.packet_valid = enqueue_valid;
  assign packets.packet       = enqueue_packet;
  assign packets.free_valid   = drop_valid;
  assign packets.free_head    = drop_head;
  assign packets.free_cells   = drop_cells;
  assign status.skip_valid    = 1'b0;
  assign status.skip_source   = '0;

  // Test settings of the running phase
  int unsigned        phase_cell_bytes;
  int unsigned        gen_remaining;
  int unsigned        gen_min_bytes;
  int unsigned        gen_max_bytes;
  int unsigned        gen_big_percent;
  int unsigned        gen_drop_percent;
  int unsigned        gen_mc_percent;
  int unsigned        gen_mc_empty_percent;
  int unsigned        link_valid_percent;
  int unsigned        ecell_ready_percent;
  int unsigned        tready_percent;
  int unsigned        pause_toggle_per_mille;
  bit                 pause_enabled;
  bit                 hold_output;
  bit                 gen_ports_in_turn;
  bit                 gen_last_port_first;
  int unsigned        gen_turn;
  logic         [7:0] class_mask;
  int unsigned        port_list              [        $];

  // Packets, keyed by id, which is also the packet sequence number
  int unsigned        pkt_bytes              [int];
  int unsigned        pkt_cells              [int];
  int unsigned        pkt_src                [int];
  int unsigned        pkt_lane               [int];
  int unsigned        pkt_class              [int];
  bit                 pkt_mc                 [int];
  logic         [7:0] pkt_lanes              [int];
  bit                 pkt_drop               [int];
  int unsigned        pkt_received           [int];
  int unsigned        pkt_slot               [int];
  int unsigned        next_id;
  int unsigned        open_packets;
  int unsigned        seq_counter;

  // Cells waiting in each link buffer, as id * 128 + cell index
  int unsigned        link_queue             [NUM_LINKS] [$];

  // Expected admission results
  egress_cell_t       expected_cells         [        $];
  typedef struct {
    logic [FLOW_W-1:0] flow;
    logic [CELL_LEN_W-1:0]   bytes;
    logic                    multicast;
  } arrival_t;
  arrival_t expected_arrivals[$];

  // Reassembly model
  typedef struct {
    int unsigned from;
    int unsigned       to;
    int                id;
  } link_write_t;
  link_write_t                         link_writes       [          $];
  int                                  complete_queue    [          $];
  int                                  enqueue_wait      [          $];
  longint unsigned                     lane_enqueued     [  NUM_LANES];

  // Queue model
  int unsigned                         model_packets     [NUM_EQUEUES];
  int unsigned                         model_slots       [NUM_EQUEUES];
  int                                  expected_queue    [NUM_EQUEUES] [          $];
  int                                  port_order        [  NUM_LANES] [          $];
  bit                                  slot_owned        [  EGR_SLOTS];
  int                                  slot_class        [  EGR_SLOTS];
  bit                                  slot_multicast    [  EGR_SLOTS];
  logic            [              7:0] slot_lanes        [  EGR_SLOTS];

  // Multicast groups as the register block holds them, and copies due at the queues
  logic            [    NUM_LANES-1:0] group_lanes       [NUM_MC_GROUPS];
  typedef struct {
    int          id;
    int unsigned lane;
    longint unsigned due;
  } copy_t;
  copy_t                               copies_due        [          $];

  // Multicast admission model: cells admitted per class, with the counts of three cycles ago
  int unsigned                         mc_admitted       [NUM_CLASSES];
  int unsigned                         mc_admitted_old   [NUM_CLASSES] [3];
  int unsigned                         mc_dropped_cells  [NUM_CLASSES];
  int unsigned                         mc_freed_cells    [NUM_CLASSES];
  bit                                  admission_check;
  int unsigned                         drops_required;
  int unsigned                         keeps_required;
  int unsigned                         admission_open_calls;
  int unsigned                         congestion_checks;
  int unsigned                         owned_count;

  // Class selection model
  int unsigned                         wrr_current       [  NUM_LANES];
  int unsigned                         wrr_credit        [  NUM_LANES];

  // Output model
  int                                  out_id            [  NUM_LANES];
  int unsigned                         out_beat          [  NUM_LANES];

  // Statistics
  int unsigned                         delivered;
  int unsigned                         generated_by_port [  NUM_LANES];
  int unsigned                         delivered_by_port [  NUM_LANES];
  int unsigned                         dropped;
  int unsigned                         lane_drops;
  int unsigned                         lane_drops_by_port[  NUM_LANES];
  int unsigned                         eps_drop_events;
  bit                                  copy_droppable    [int];
  bit                                  hold_enqueue;
  logic            [    NUM_LANES-1:0] serving_model;
  longint unsigned                     serving_fall      [  NUM_LANES];
  longint unsigned                     serving_fall_stalls[NUM_LANES];
  int unsigned                         late_drop_start_max;
  int unsigned                         expected_total;
  int unsigned                         pops_by_class     [  NUM_LANES] [NUM_CLASSES];
  int unsigned                         full_pops         [  NUM_LANES];
  int unsigned                         full_pops_by_class[  NUM_LANES] [NUM_CLASSES];
  int unsigned                         beats_by_port     [  NUM_LANES];
  int unsigned                         window_beats;
  bit                                  window_open;
  int unsigned                         stall_cycles;
  int unsigned                         admitted;
  int unsigned                         max_owned;
  longint unsigned                     cycle;
  int unsigned                         phase_errors;
  int unsigned                         total_checks;
  int unsigned                         phases_passed;
  int unsigned                         phases_failed;
  bit                                  traffic_on;
  logic            [  NUM_CLASSES-1:0] strict_setting;
  logic            [NUM_CLASSES*8-1:0] weight_setting;

  // Payload byte of a packet
  function automatic logic [7:0] payload_byte(int unsigned id, int unsigned index);
    logic [31:0] value;
    value = (id * 32'h9e37_79b1) ^ (index * 32'h85eb_ca6b) ^ 32'h1234_5678;
    value = value ^ (value >> 15);
    value = value * 32'h2c1b_3c6d;
    value = value ^ (value >> 13);
    return value[7:0];
  endfunction

  function automatic int unsigned cell_size_bytes();
    return phase_cell_bytes;
  endfunction

  task automatic fail(string message);
    phase_errors++;
    if (phase_errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endtask

  // Pause as registered by the port scheduler, and when each bit rose
  logic            [PAUSE_W-1:0] pause_seen;
  longint unsigned               pause_rise       [PAUSE_W];
  longint unsigned               pause_rise_stalls[PAUSE_W];
  longint unsigned               output_stalls;
  int unsigned                   returns_seen;
  int unsigned                   late_start_max;

  // A packet may start at most 8 cycles after its pause bit rose, not counting cycles in which the bus was stalled
  task automatic check_pause_start();
    int unsigned bit_index;
    longint unsigned delay;
    htx_user_t user;
    user = tuser;
    bit_index = tdest * NUM_CLASSES + user.tclass;
    total_checks++;
    if (pause_seen[bit_index]) begin
      delay = cycle - pause_rise[bit_index] - (output_stalls - pause_rise_stalls[bit_index]);
      if (delay > late_start_max) late_start_max = delay;
      if (delay > 8) fail($sformatf("port %0d class %0d started %0d cycles after pause", tdest, user.tclass, delay));
    end
  endtask

  // Class choice of one port, written from the selection rule
  function automatic int model_choice(int unsigned port, logic [7:0] eligible);
    logic [7:0] weighted;
    for (int tclass = NUM_CLASSES - 1; tclass >= 0; tclass--) begin
      if (eligible[tclass] && cfg.eps_class_strict[tclass]) return tclass;
    end
    weighted = eligible & ~cfg.eps_class_strict;
    if (weighted == '0) return -1;
    if (weighted[wrr_current[port]] && wrr_credit[port] > 0) return int'(wrr_current[port]);
    for (int step = 1; step <= NUM_CLASSES; step++) begin
      int unsigned tclass;
      tclass = (wrr_current[port] + step) % NUM_CLASSES;
      if (weighted[tclass]) return int'(tclass);
    end
    return -1;
  endfunction

  function automatic void model_take(int unsigned port, int unsigned tclass);
    int unsigned weight;
    if (cfg.eps_class_strict[tclass]) return;
    if (tclass == wrr_current[port] && wrr_credit[port] > 0) begin
      wrr_credit[port]--;
    end else begin
      weight = cfg.eps_class_weight[tclass*8+:8];
      wrr_current[port] = tclass;
      wrr_credit[port] = (weight == 0) ? 0 : weight - 1;
    end
  endfunction

  // Lanes that are the enabled first lane of a port
  function automatic logic [NUM_LANES-1:0] lanes_in_service();
    logic [NUM_LANES-1:0] lanes;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lanes[lane] = (port_of_lane(cfg.breakout, LANE_W'(lane)) == LANE_W'(lane)) && cfg.lane_enable[lane];
    end
    return lanes;
  endfunction

  // Whether the beat on the bus is the first beat of a packet
  function automatic bit first_beat_matches(int id);
    htx_user_t user;
    int unsigned count;
    user  = tuser;
    count = (pkt_bytes[id] < 16) ? pkt_bytes[id] : 16;
    if (user.tclass != CLASS_W'(pkt_class[id]) || user.src_adapter != ADAPTER_W'(pkt_src[id])) return 1'b0;
    for (int j = 0; j < count; j++) begin
      if (tdata[8*j+:8] !== payload_byte(id, j)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Popped copies not yet on the bus that the port may have dropped
  function automatic int unsigned droppable_left();
    int unsigned count;
    count = 0;
    for (int port = 0; port < NUM_LANES; port++) begin
      foreach (port_order[port][index]) begin
        if (copy_droppable.exists(port_order[port][index] * NUM_LANES + port)) count++;
      end
    end
    return count;
  endfunction

  // Header and data of one cell
  function automatic cell_header_t make_header(int unsigned code);
    cell_header_t header;
    int unsigned  id;
    int unsigned  index;
    int unsigned  size;
    id = code / 128;
    index = code % 128;
    size = cell_size_bytes();
    header = '0;
    header.cell_type = pkt_mc[id] ? CELL_MULTICAST : CELL_UNICAST;
    header.src_adapter = ADAPTER_W'(pkt_src[id]);
    header.dst_lane = LANE_W'(pkt_lane[id]);
    header.tclass = CLASS_W'(pkt_class[id]);
    header.mc_group = group_of(id);
    header.seq = SEQ_W'(seq_counter);
    header.packet_seq = SEQ_W'(id);
    header.cell_index = CELL_INDEX_W'(index);
    header.first = (index == 0);
    header.last = (index == pkt_cells[id] - 1);
    header.length = CELL_LEN_W'((pkt_bytes[id] - index * size) < size ? pkt_bytes[id] - index * size : size);
    return header;
  endfunction

  function automatic logic [SLOT_W-1:0] make_data(int unsigned code, int unsigned length);
    logic [SLOT_W-1:0] data;
    int unsigned id;
    int unsigned index;
    id = code / 128;
    index = code % 128;
    for (int j = 0; j < SLOT_BYTES; j++) begin
      data[8*j+:8] = (j < length) ? payload_byte(id, index * cell_size_bytes() + j) : 8'($urandom);
    end
    return data;
  endfunction

  function automatic logic [MCGROUP_W-1:0] group_of(int unsigned id);
    return MCGROUP_W'(id * 7);
  endfunction

  // Create one packet and spread its cells over the links
  task automatic generate_packet();
    int unsigned id;
    int unsigned bytes;
    id = next_id;
    next_id = (next_id + 1) % 65536;
    if ($urandom_range(99) < gen_big_percent) bytes = $urandom_range(MAX_PACKET, 2000);
    else bytes = $urandom_range(gen_max_bytes, gen_min_bytes);
    pkt_bytes[id] = bytes;
    pkt_cells[id] = (bytes + cell_size_bytes() - 1) / cell_size_bytes();
    pkt_src[id]   = $urandom_range(NUM_ADAPTERS - 1);
    if (gen_ports_in_turn) begin
      int unsigned turn;
      turn = gen_turn % port_list.size();
      pkt_lane[id] = port_list[gen_last_port_first ? port_list.size() - 1 - turn : turn];
      gen_turn++;
    end else begin
      pkt_lane[id] = port_list[$urandom_range(port_list.size()-1)];
    end
    begin
      int unsigned tclass;
      do tclass = $urandom_range(NUM_CLASSES - 1); while (!class_mask[tclass]);
      pkt_class[id] = tclass;
    end
    pkt_mc[id] = ($urandom_range(99) < gen_mc_percent);
    pkt_lanes[id] = 8'(1) << pkt_lane[id];
    if (pkt_mc[id]) begin
      pkt_lanes[id] = '0;
      if ($urandom_range(99) >= gen_mc_empty_percent) begin
        do begin
          foreach (port_list[index]) if ($urandom_range(1)) pkt_lanes[id][port_list[index]] = 1'b1;
        end while (pkt_lanes[id] == '0);
      end
      group_lanes[group_of(id)] = pkt_lanes[id];
    end
    pkt_drop[id] = ($urandom_range(99) < gen_drop_percent);
    pkt_received[id] = 0;
    if (!pkt_drop[id]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (pkt_lanes[id][lane]) begin
          expected_total++;
          generated_by_port[lane]++;
        end
      end
    end
    for (int unsigned index = 0; index < pkt_cells[id]; index++) begin
      link_queue[$urandom_range(NUM_LINKS-1)].push_back(id * 128 + index);
    end
    open_packets++;
  endtask

  // Clear the models at reset
  task automatic clear_models();
    for (int link = 0; link < NUM_LINKS; link++) link_queue[link].delete();
    expected_cells.delete();
    expected_arrivals.delete();
    copies_due.delete();
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      mc_admitted[tclass] = 0;
      mc_dropped_cells[tclass] = 0;
      mc_freed_cells[tclass] = 0;
      for (int age = 0; age < 3; age++) mc_admitted_old[tclass][age] = 0;
    end
    link_writes.delete();
    complete_queue.delete();
    enqueue_wait.delete();
    for (int queue = 0; queue < NUM_EQUEUES; queue++) begin
      model_packets[queue] = 0;
      model_slots[queue]   = 0;
      expected_queue[queue].delete();
    end
    for (int port = 0; port < NUM_LANES; port++) begin
      port_order[port].delete();
      wrr_current[port] = 0;
      wrr_credit[port] = 0;
      out_id[port] = -1;
      out_beat[port] = 0;
      generated_by_port[port] = 0;
      delivered_by_port[port] = 0;
    end
    for (int slot = 0; slot < EGR_SLOTS; slot++) begin
      slot_owned[slot] = 1'b0;
      slot_class[slot] = -1;
      slot_lanes[slot] = '0;
    end
    pkt_bytes.delete();
    pkt_cells.delete();
    pkt_src.delete();
    pkt_lane.delete();
    pkt_class.delete();
    pkt_mc.delete();
    pkt_lanes.delete();
    pkt_drop.delete();
    pkt_received.delete();
    pkt_slot.delete();
    owned_count = 0;
    open_packets = 0;
    gen_remaining = 0;
    delivered = 0;
    dropped = 0;
    lane_drops = 0;
    eps_drop_events = 0;
    copy_droppable.delete();
    foreach (lane_drops_by_port[port]) lane_drops_by_port[port] = 0;
    expected_total = 0;
  endtask

  // Drop rule of a finished multicast packet, from the class occupancy bounds
  // With the output held, few slots leave except through dropped packets, so the occupancy that the rule
  // compares lies between the cells admitted three cycles ago less every dropped and every freed cell, and
  // the cells admitted three cycles ago. Between the bounds either outcome is legal and the unit's choice is followed.
  task automatic decide_admission(input int id, output bit dropped);
    int unsigned tclass;
    int lower;
    int upper;
    bit dut_drop;
    tclass   = pkt_class[id];
    dut_drop = u_eoq.u_replicate.drop_now;
    if (!admission_check) begin
      total_checks++;
      if (dut_drop) fail($sformatf("multicast packet %0d dropped with admission at its reset thresholds", id));
      dropped = dut_drop;
      return;
    end
    lower = int'(mc_admitted_old[tclass][2]) - int'(mc_dropped_cells[tclass]) - int'(mc_freed_cells[tclass]);
    upper = int'(mc_admitted_old[tclass][2]);
    total_checks++;
    if (cfg.lossless[tclass] || upper <= int'(cfg.eoq_mc_drop_threshold)) begin
      keeps_required++;
      if (dut_drop) fail($sformatf("multicast packet %0d of class %0d dropped at %0d to %0d slots", id, tclass, lower,
                                   upper));
      dropped = 1'b0;
      return;
    end
    if (lower > int'(cfg.eoq_mc_drop_threshold)) begin
      drops_required++;
      if (!dut_drop) fail($sformatf("multicast packet %0d of class %0d kept at %0d to %0d slots", id, tclass, lower,
                                    upper));
      dropped = 1'b1;
      return;
    end
    admission_open_calls++;
    dropped = dut_drop;
  endtask

  task automatic check_congestion();
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      int lower;
      int upper;
      lower = int'(mc_admitted_old[tclass][2]) - int'(mc_dropped_cells[tclass]) - int'(mc_freed_cells[tclass]);
      upper = int'(mc_admitted_old[tclass][2]);
      if (lower > int'(cfg.eoq_mc_congestion_threshold) && !mc_congested[tclass]) begin
        fail($sformatf("class %0d not congested at %0d to %0d multicast slots", tclass, lower, upper));
      end
      if (upper <= int'(cfg.eoq_mc_congestion_threshold) && mc_congested[tclass]) begin
        fail($sformatf("class %0d congested at %0d to %0d multicast slots", tclass, lower, upper));
      end
      congestion_checks++;
    end
  endtask

  // One packet or copy into its queue
  task automatic enqueue_copy(int id, int unsigned lane);
    int unsigned queue;
    queue = lane * NUM_CLASSES + pkt_class[id];
    lane_enqueued[lane] = cycle;
    expected_queue[queue].push_back(id);
    model_packets[queue]++;
    model_slots[queue] += pkt_cells[id];
    for (int index = 0; index < pkt_cells[id]; index++) begin
      slot_class[pkt_slot[id*128+index]] = pkt_class[id];
      slot_multicast[pkt_slot[id*128+index]] = pkt_mc[id];
      slot_lanes[pkt_slot[id*128+index]][lane] = 1'b1;
    end
  endtask

  // Group table read port, answering one cycle after the read
  always @(posedge clk) begin
    if (mc_lane_table.read) mc_lane_table.data <= group_lanes[mc_lane_table.address];
  end

  int          last_beat_id = -1;
  int          last_beat_port = -1;
  int unsigned cover_mc_interleave = 0;
  int unsigned cover_count_forward = 0;
  int unsigned cover_mc_unread = 0;

  // Check one output beat against the packet model
  task automatic check_beat();
    int id;
    int unsigned port;
    int unsigned offset;
    int unsigned count;
    htx_user_t user;
    logic [HOST_BYTES-1:0] keep;
    port = tdest;
    user = tuser;
    total_checks++;
    if (out_id[port] < 0) begin
      while (port_order[port].size() != 0 && copy_droppable.exists(port_order[port][0] * NUM_LANES + port) &&
             !first_beat_matches(port_order[port][0])) begin
        void'(port_order[port].pop_front());
        lane_drops++;
        lane_drops_by_port[port]++;
      end
      if (!serving_model[port]) begin
        longint unsigned delay;
        delay = cycle - serving_fall[port] - (output_stalls - serving_fall_stalls[port]);
        if (delay > late_drop_start_max) late_drop_start_max = delay;
        if (delay > 8) fail($sformatf("port %0d started a packet %0d cycles after it left service", port, delay));
      end
      if (port_order[port].size() == 0) begin
        fail($sformatf("beat on port %0d with no popped packet", port));
        return;
      end
      out_id[port]   = port_order[port].pop_front();
      out_beat[port] = 0;
    end
    id = out_id[port];
    offset = out_beat[port] * HOST_BYTES;
    count = (pkt_bytes[id] - offset) < HOST_BYTES ? pkt_bytes[id] - offset : HOST_BYTES;
    keep = (count == HOST_BYTES) ? '1 : ((HOST_BYTES'(1) << count) - 1'b1);
    if (tkeep !== keep)
      fail($sformatf("packet %0d beat %0d keep %h, expected %0d bytes", id, out_beat[port], tkeep, count));
    if (tlast !== (offset + count == pkt_bytes[id]))
      fail($sformatf("packet %0d beat %0d last %b", id, out_beat[port], tlast));
    if (user.tclass != CLASS_W'(pkt_class[id]) || user.src_adapter != ADAPTER_W'(pkt_src[id]) ||
        user.multicast != pkt_mc[id] || user.reserved != '0) begin
      fail($sformatf("packet %0d user %h", id, tuser));
    end
    for (int j = 0; j < count; j++) begin
      if (tdata[8*j+:8] !== payload_byte(id, offset + j)) begin
        fail($sformatf(
             "packet %0d (%0d bytes) byte %0d is %h, expected %h",
             id,
             pkt_bytes[id],
             offset + j,
             tdata[8*j+:8],
             payload_byte(
                 id, offset + j
             )
             ));
        break;
      end
    end
    if (last_beat_id == id && last_beat_port != int'(port) && pkt_mc[id]) cover_mc_interleave++;
    last_beat_id   = id;
    last_beat_port = port;
    out_beat[port]++;
    if (tlast) begin
      out_id[port] = -1;
      delivered++;
      delivered_by_port[port]++;
    end
  endtask

  // Corner cases reached, counted from inside the units
  int unsigned cover_pop_follows;
  int unsigned cover_busy_only;
  int unsigned window_follow_pops;
  logic last_pop_valid = 1'b0;
  logic [EQUEUE_W-1:0] last_pop_queue;
  int unsigned cover_pop_forward;
  int unsigned cover_walk_yield;
  int unsigned cover_need_read;
  int unsigned cover_third_read;
  int unsigned cover_two_frees;
  int unsigned cover_crossing;
  int unsigned cover_reorder_stall;
  int unsigned cover_prefetch_full;
  int unsigned cover_giveback_empty;
  int unsigned cover_giveback_linked;
  int unsigned cover_giveback_started[NUM_LANES];

  for (genvar port = 0; port < NUM_LANES; port++) begin : g_cover_port
    always @(posedge clk) begin
      if (rst_n && u_eps.g_port[port].u_port.giveback_active) cover_giveback_started[port]++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (queue_read.pop_valid && last_pop_valid && queue_read.pop_queue == last_pop_queue) begin
        cover_pop_follows++;
        if (window_open) window_follow_pops++;
      end
      if (u_eoq.link_any && u_eoq.u_alloc.ready_valid != '0 &&
          (u_eoq.u_alloc.ready_valid & ~u_eoq.busy_next) == '0) begin
        cover_busy_only++;
      end
      last_pop_valid <= queue_read.pop_valid;
      last_pop_queue <= queue_read.pop_queue;
      if (queue_read.pop_valid && u_eoq.u_queues.pop_forward) cover_pop_forward++;
      if (u_eoq.u_release.walk_active && queue_read.free_valid) cover_walk_yield++;
      if (u_eps.skip_any) cover_need_read++;
      if (u_eps.third_any) cover_third_read++;
      if (u_eps.beat_any && u_eps.free_second[u_eps.beat_port]) cover_two_frees++;
      if (u_eps.beat_any && u_eps.second_valid[u_eps.beat_port] &&
          u_eps.second_slot[u_eps.beat_port] != u_eps.first_slot[u_eps.beat_port]) begin
        cover_crossing++;
      end
      if (cells.valid && !cells.ready) cover_reorder_stall++;
      if (u_eoq.u_release.count_valid && u_eoq.u_release.count_shared && u_eoq.u_release.writeback_valid &&
          u_eoq.u_release.writeback_slot == u_eoq.u_release.count_slot) begin
        cover_count_forward++;
      end
      if (u_eoq.unread_valid && u_eoq.unread_ready) cover_mc_unread++;
      if (queue_read.return_valid && !u_eoq.u_queues.giveback_link) cover_giveback_empty++;
      if (queue_read.return_valid && u_eoq.u_queues.giveback_link) cover_giveback_linked++;
      if (u_eps.is_port != '0 && (u_eps.is_port & u_eps.prefetch_ready) != u_eps.is_port) cover_prefetch_full++;
    end
  end

  task automatic report_cover(string name, int unsigned count);
    $display("  cover %s: %0d", name, count);
    total_checks++;
    if (count == 0) begin
      phases_failed++;
      $display("FAIL cover %s never reached", name);
    end
  endtask

  // Cycle-by-cycle model, sampled before the clock edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("FATAL: cycle watchdog expired");
      $display("0 passed, %0d failed", phases_passed + phases_failed + 1);
      $finish;
    end
    if (!rst_n) begin
      clear_models();
      for (int link = 0; link < NUM_LINKS; link++) link_valid[link] <= 1'b0;
      chain_link_valid <= 1'b0;
      enqueue_valid <= 1'b0;
      drop_valid <= 1'b0;
      ecell_ready <= 1'b0;
      tready <= 1'b0;
    end else begin
      // Nothing may be taken before run
      if (!cfg.run) begin
        for (int link = 0; link < NUM_LINKS; link++) begin
          if (link_ready[link]) fail("link buffer read before run");
        end
        if (packets.packet_ready || packets.free_ready) fail("reassembly accepted before run");
      end

      // Occupancy per queue
      for (int queue = 0; queue < NUM_EQUEUES; queue++) begin
        if (status.queue_slots[queue] != ECOUNT_W'(model_slots[queue])) begin
          fail($sformatf("queue %0d holds %0d slots, expected %0d", queue, status.queue_slots[queue], model_slots[queue]
               ));
        end
      end

      // Link handshakes
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (link_valid[link] && link_ready[link]) begin
          egress_cell_t expected;
          cell_header_t header;
          header = link_header[link];
          expected = '{
              slot: '0,
              link: LINK_ID_W'(link),
              src_adapter: header.src_adapter,
              dst_lane: header.dst_lane,
              tclass: header.tclass,
              multicast: header.cell_type == CELL_MULTICAST,
              mc_group: header.mc_group,
              seq: header.seq,
              packet_seq: header.packet_seq,
              cell_index: header.cell_index,
              first: header.first,
              last: header.last,
              length: header.length
          };
          expected_cells.push_back(expected);
          expected_arrivals.push_back('{flow : flow_index(header.dst_lane, header.tclass, header.src_adapter),
                                      bytes: header.length, multicast: header.cell_type == CELL_MULTICAST});
          void'(link_queue[link].pop_front());
          admitted++;
          if (header.cell_type == CELL_MULTICAST) mc_admitted[header.tclass]++;
        end
      end

      // Arrivals follow admission by one cycle
      if (status.arrival_valid) begin
        arrival_t expected;
        total_checks++;
        if (expected_arrivals.size() == 0) begin
          fail("arrival without admission");
        end else begin
          expected = expected_arrivals.pop_front();
          if (status.arrival_flow != expected.flow || status.arrival_bytes != expected.bytes ||
              status.arrival_multicast != expected.multicast) begin
            fail($sformatf(
                 "arrival flow %0d bytes %0d mc %b, expected flow %0d bytes %0d mc %b",
                 status.arrival_flow,
                 status.arrival_bytes,
                 status.arrival_multicast,
                 expected.flow,
                 expected.bytes,
                 expected.multicast
                 ));
          end
        end
      end

      // Admitted cells toward reassembly
      if (cells.valid && ecell_ready) begin
        egress_cell_t got;
        egress_cell_t expected;
        int unsigned  id;
        got = cells.info;
        total_checks++;
        if (expected_cells.size() == 0) begin
          fail("cell handed to reorder without admission");
        end else begin
          expected = expected_cells.pop_front();
          expected.slot = got.slot;
          if (got !== expected) fail($sformatf("cell info %h, expected %h", got, expected));
          if (slot_owned[got.slot]) fail($sformatf("slot %0d allocated twice", got.slot));
          slot_owned[got.slot] = 1'b1;
          slot_class[got.slot] = -1;
          slot_lanes[got.slot] = '0;
          owned_count++;
          if (owned_count > max_owned) max_owned = owned_count;
          id = got.packet_seq;
          pkt_slot[id*128+got.cell_index] = got.slot;
          pkt_received[id]++;
          if (pkt_received[id] == pkt_cells[id]) begin
            open_packets--;
            complete_queue.push_back(id);
          end
        end
      end

      // Host frees of single slots
      if (queue_read.free_valid) begin
        int unsigned slot;
        slot = queue_read.free_slot;
        total_checks++;
        if (!slot_owned[slot]) begin
          fail($sformatf("host freed slot %0d it does not hold", slot));
        end else if (slot_class[slot] != int'(queue_read.free_queue[CLASS_W-1:0]) ||
                     !slot_lanes[slot][queue_read.free_queue[EQUEUE_W-1:CLASS_W]]) begin
          fail($sformatf("slot %0d freed from queue %0d, held by class %0d lanes %b", slot, queue_read.free_queue,
                         slot_class[slot], slot_lanes[slot]));
        end else begin
          slot_lanes[slot][queue_read.free_queue[EQUEUE_W-1:CLASS_W]] = 1'b0;
          if (slot_lanes[slot] == '0) begin
            slot_owned[slot] = 1'b0;
            owned_count--;
            if (slot_multicast[slot]) mc_freed_cells[slot_class[slot]]++;
          end
        end
        model_slots[queue_read.free_queue]--;
      end

      if (status.admission_stall) stall_cycles++;

      // Pops, checked against the class selection model
      if (queue_read.pop_valid) begin
        int unsigned port;
        int unsigned tclass;
        int choice;
        logic [7:0] eligible;
        port   = queue_read.pop_queue[EQUEUE_W-1:CLASS_W];
        tclass = queue_read.pop_queue[CLASS_W-1:0];
        for (int c = 0; c < NUM_CLASSES; c++) begin
          eligible[c] = (model_packets[port*NUM_CLASSES+c] != 0) &&
              !(pause_seen[port*NUM_CLASSES+c] && serving_model[port]);
        end
        choice = model_choice(port, eligible);
        total_checks++;
        if (pause_seen[port*NUM_CLASSES+tclass] && serving_model[port]) begin
          fail($sformatf("pop of paused port %0d class %0d", port, tclass));
        end
        if (choice != int'(tclass)) begin
          fail($sformatf("port %0d popped class %0d, model chose %0d (eligible %b)", port, tclass, choice, eligible));
        end
        if (expected_queue[port*NUM_CLASSES+tclass].size() == 0) begin
          fail($sformatf("pop of empty queue %0d", port * NUM_CLASSES + tclass));
        end else begin
          port_order[port].push_back(expected_queue[port*NUM_CLASSES+tclass].pop_front());
          if (!serving_model[port]) copy_droppable[port_order[port][$]*NUM_LANES+port] = 1'b1;
          model_packets[port*NUM_CLASSES+tclass]--;
        end
        model_take(port, tclass);
        pops_by_class[port][tclass]++;
        if (eligible == '1) begin
          full_pops[port]++;
          full_pops_by_class[port][tclass]++;
        end
      end

      // Packets handed back to the head of a paused queue, newest first
      if (queue_read.return_valid) begin
        int unsigned port;
        int unsigned queue;
        int found;
        port  = queue_read.return_queue[EQUEUE_W-1:CLASS_W];
        queue = queue_read.return_queue;
        found = -1;
        total_checks++;
        returns_seen++;
        if (!pause_seen[queue]) fail($sformatf("queue %0d handed back while not paused", queue));
        for (int index = port_order[port].size() - 1; index >= 0 && found < 0; index--) begin
          if (port * NUM_CLASSES + pkt_class[port_order[port][index]] == queue) begin
            found = index;
          end
        end
        if (found < 0) begin
          fail($sformatf("queue %0d handed back a packet while none was waiting", queue));
        end else if (pkt_slot[port_order[port][found]*128] != queue_read.return_slot) begin
          fail($sformatf(
               "queue %0d handed back slot %0d, newest waiting is slot %0d",
               queue,
               queue_read.return_slot,
               pkt_slot[port_order[port][found]*128]
               ));
        end else begin
          expected_queue[queue].push_front(port_order[port][found]);
          port_order[port].delete(found);
          model_packets[queue]++;
        end
      end

      // Host transmit beats
      if (tvalid && tready) begin
        if (out_id[tdest] < 0) check_pause_start();
        check_beat();
        if (window_open) begin
          beats_by_port[tdest]++;
          window_beats++;
        end
      end

      // Copies of a multicast packet reach their queues one per cycle, lowest lane first, from the second
      // cycle after it was taken, skipping cycles with a hand-back
      if (copies_due.size() != 0 && cycle >= copies_due[0].due && !queue_read.return_valid) begin
        copy_t copy;
        copy = copies_due.pop_front();
        enqueue_copy(copy.id, copy.lane);
      end

      // Enqueue and chain free handshakes
      if (enqueue_valid && packets.packet_ready) begin
        int id;
        bit admission_drop;
        id = enqueue_wait.pop_front();
        admission_drop = 1'b0;
        if (pkt_mc[id]) decide_admission(id, admission_drop);
        if (admission_drop) begin
          for (int index = 0; index < pkt_cells[id]; index++) begin
            slot_owned[pkt_slot[id*128+index]] = 1'b0;
            owned_count--;
          end
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (pkt_lanes[id][lane]) begin
              expected_total--;
              generated_by_port[lane]--;
            end
          end
          mc_dropped_cells[pkt_class[id]] += pkt_cells[id];
        end else if (!pkt_mc[id]) begin
          enqueue_copy(id, pkt_lane[id]);
        end else begin
          // Copy only to lanes in service, and take the others off the expected counts
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (pkt_lanes[id][lane] && !lanes_in_service()[lane]) begin
              pkt_lanes[id][lane] = 1'b0;
              expected_total--;
              generated_by_port[lane]--;
            end
          end
          if (pkt_lanes[id] == '0) begin
            for (int index = 0; index < pkt_cells[id]; index++) begin
              slot_owned[pkt_slot[id*128+index]] = 1'b0;
              owned_count--;
            end
          end else begin
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              if (pkt_lanes[id][lane]) copies_due.push_back('{id: id, lane: lane, due: cycle + 2});
            end
          end
        end
        enqueue_valid <= 1'b0;
      end
      if (drop_valid && packets.free_ready) begin
        int id;
        id = enqueue_wait.pop_front();
        for (int index = 0; index < pkt_cells[id]; index++) begin
          slot_owned[pkt_slot[id*128+index]] = 1'b0;
          owned_count--;
        end
        dropped++;
        drop_valid <= 1'b0;
      end

      // Write chain links of completed packets, one per cycle
      chain_link_valid <= 1'b0;
      if (complete_queue.size() != 0 && link_writes.size() == 0) begin
        int id;
        id = complete_queue.pop_front();
        for (int index = 0; index + 1 < pkt_cells[id]; index++) begin
          link_writes.push_back('{from : pkt_slot[id*128+index], to: pkt_slot[id*128+index+1], id: -1});
        end
        if (link_writes.size() == 0) enqueue_wait.push_back(id);
        else link_writes[$].id = id;
      end else if (link_writes.size() != 0) begin
        link_write_t write;
        write = link_writes.pop_front();
        chain_link_valid <= 1'b1;
        chain_link_from <= ESLOT_W'(write.from);
        chain_link_to <= ESLOT_W'(write.to);
        if (write.id >= 0) enqueue_wait.push_back(write.id);
      end

      // Offer the oldest finished packet, enqueued or dropped
      if (!(enqueue_valid && !packets.packet_ready) && !(drop_valid && !packets.free_ready) &&
          !(enqueue_valid && packets.packet_ready && enqueue_wait.size() == 0) &&
          !(drop_valid && packets.free_ready && enqueue_wait.size() == 0)) begin
        if (enqueue_wait.size() != 0 && !hold_enqueue && $urandom_range(99) < 80) begin
          int id;
          id = enqueue_wait[0];
          if (pkt_drop[id]) begin
            drop_valid <= 1'b1;
            drop_head  <= ESLOT_W'(pkt_slot[id*128]);
            drop_cells <= (CELL_INDEX_W + 1)'(pkt_cells[id]);
          end else begin
            enqueue_valid <= 1'b1;
            enqueue_packet <= '{
                head: ESLOT_W'(pkt_slot[id*128]),
                tail: ESLOT_W'(pkt_slot[id*128+pkt_cells[id]-1]),
                cells: (CELL_INDEX_W + 1)'(pkt_cells[id]),
                bytes: PKT_LEN_W'(pkt_bytes[id]),
                src_adapter: ADAPTER_W'(pkt_src[id]),
                dst_lane: LANE_W'(pkt_lane[id]),
                tclass: CLASS_W'(pkt_class[id]),
                multicast: pkt_mc[id],
                mc_group: group_of(id)
            };
          end
        end
      end

      // Generate traffic
      if (traffic_on && gen_remaining != 0 && open_packets < MAX_OPEN) begin
        generate_packet();
        gen_remaining--;
      end

      // Offer link cells with random gaps, holding each until taken
      for (int link = 0; link < NUM_LINKS; link++) begin
        bit taken;
        taken = link_valid[link] && link_ready[link];
        if ((!link_valid[link] || taken)) begin
          if (link_queue[link].size() != 0 && traffic_on && $urandom_range(99) < link_valid_percent) begin
            cell_header_t header;
            header = make_header(link_queue[link][0]);
            link_valid[link]  <= 1'b1;
            link_header[link] <= header;
            link_data[link]   <= make_data(link_queue[link][0], header.length);
            seq_counter++;
          end else begin
            link_valid[link] <= 1'b0;
          end
        end
      end

      // Track pause as the port scheduler sees it
      if (tvalid && !tready) output_stalls++;
      for (int bit_index = 0; bit_index < PAUSE_W; bit_index++) begin
        if (pause_in[bit_index] && !pause_seen[bit_index]) begin
          pause_rise[bit_index] = cycle;
          pause_rise_stalls[bit_index] = output_stalls;
        end
      end
      pause_seen = pause_in;

      // Track the ports in service as the port scheduler registers them
      if (eps_events.packet_dropped) eps_drop_events++;
      for (int port = 0; port < NUM_LANES; port++) begin
        if (serving_model[port] && !lanes_in_service()[port]) begin
          serving_fall[port] = cycle;
          serving_fall_stalls[port] = output_stalls;
        end
      end
      serving_model = lanes_in_service();
      for (int port = 0; port < NUM_LANES; port++) begin
        if (!serving_model[port]) begin
          foreach (port_order[port][index]) copy_droppable[port_order[port][index]*NUM_LANES+port] = 1'b1;
        end
      end

      // Congestion outputs against the occupancy bounds
      if (admission_check) check_congestion();

      // Shift the admission history
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        mc_admitted_old[tclass][2] = mc_admitted_old[tclass][1];
        mc_admitted_old[tclass][1] = mc_admitted_old[tclass][0];
        mc_admitted_old[tclass][0] = mc_admitted[tclass];
      end

      // Random readiness and pause
      ecell_ready <= ($urandom_range(99) < ecell_ready_percent);
      tready <= !hold_output && ($urandom_range(99) < tready_percent);
      if (pause_enabled) begin
        logic [PAUSE_W-1:0] next_pause;
        next_pause = pause_in;
        for (int bit_index = 0; bit_index < PAUSE_W; bit_index++) begin
          if ($urandom_range(999) < pause_toggle_per_mille) next_pause[bit_index] = !next_pause[bit_index];
        end
        pause_in <= next_pause;
      end else begin
        pause_in <= '0;
      end
    end
  end

  // Reset, then wait for the free lists and start
  task automatic reset_and_start(logic [6:0] breakout, logic [7:0] lane_enable, cell_size_e size,
                                 bit offer_early = 1'b0);
    int unsigned waited;
    traffic_on = 1'b0;
    rst_n <= 1'b0;
    cfg   <= '0;
    repeat (4) @(posedge clk);
    cfg.breakout <= breakout;
    cfg.lane_enable <= lane_enable;
    cfg.cell_size <= size;
    cfg.num_classes <= 4'd8;
    cfg.eps_class_strict <= strict_setting;
    cfg.eps_class_weight <= weight_setting;
    cfg.eoq_mc_drop_threshold <= ECOUNT_W'(EGR_SLOTS);
    cfg.eoq_mc_congestion_threshold <= ECOUNT_W'(EGR_SLOTS);
    admitted = 0;
    rst_n <= 1'b1;
    traffic_on = offer_early;
    phase_cell_bytes = (size == CELL_SIZE_128) ? 128 : (size == CELL_SIZE_192) ? 192 : 256;
    port_list.delete();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (port_of_lane(breakout, LANE_W'(lane)) == LANE_W'(lane) && lane_enable[lane]) port_list.push_back(lane);
    end
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > INIT_CYCLES) break;
    end
    if (!init_done) fail("free lists not initialized within the initialization time");
    if (admitted != 0) fail("cells admitted during initialization");
    if (status.total_slots != 0) fail("occupancy not zero after initialization");
    @(posedge clk);
    cfg.run <= 1'b1;
    @(posedge clk);
    traffic_on = 1'b1;
  endtask

  task automatic set_defaults();
    gen_min_bytes = MIN_PACKET;
    gen_max_bytes = 1500;
    gen_big_percent = 3;
    gen_drop_percent = 5;
    gen_mc_percent = 10;
    gen_mc_empty_percent = 5;
    link_valid_percent = 50;
    ecell_ready_percent = 85;
    tready_percent = 75;
    pause_enabled = 1'b0;
    pause_toggle_per_mille = 0;
    hold_output = 1'b0;
    gen_ports_in_turn = 1'b0;
    gen_last_port_first = 1'b0;
    gen_turn = 0;
    class_mask = '1;
    strict_setting = '0;
    weight_setting = {8{8'd2}};
    window_open = 1'b0;
    stall_cycles = 0;
    admitted = 0;
    max_owned = 0;
    for (int port = 0; port < NUM_LANES; port++) begin
      full_pops[port] = 0;
      beats_by_port[port] = 0;
      for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
        pops_by_class[port][tclass] = 0;
        full_pops_by_class[port][tclass] = 0;
      end
    end
    window_beats = 0;
  endtask

  // Wait until every generated packet has left, then check the idle state
  task automatic drain(string name, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((gen_remaining != 0 || open_packets != 0 || delivered + lane_drops < expected_total ||
            enqueue_wait.size() != 0 || complete_queue.size() != 0 || link_writes.size() != 0) &&
           waited < limit) begin
      // Stop waiting once every slot is back and only dropped copies are missing
      if (gen_remaining == 0 && open_packets == 0 && enqueue_wait.size() == 0 && complete_queue.size() == 0 &&
          link_writes.size() == 0 && owned_count == 0 && droppable_left() != 0 &&
          delivered + lane_drops + droppable_left() == expected_total) begin
        break;
      end
      @(posedge clk);
      waited++;
      if (waited % 20000 == 0) begin
        $display("  %s: %0d cycles, %0d of %0d packets delivered, %0d slots held", name, waited, delivered,
                 expected_total, owned_count);
      end
    end
    if (waited >= limit) fail($sformatf("%s did not drain: %0d of %0d delivered", name, delivered, expected_total));
    repeat (20) @(posedge clk);

    // Count the copies that no later beat showed to be dropped, once their beats could have left
    if (droppable_left() != 0) begin
      repeat (100) @(posedge clk);
      for (int port = 0; port < NUM_LANES; port++) begin
        while (port_order[port].size() != 0 && copy_droppable.exists(port_order[port][0] * NUM_LANES + port)) begin
          void'(port_order[port].pop_front());
          lane_drops++;
          lane_drops_by_port[port]++;
        end
      end
    end
    total_checks += 2;
    if (delivered + lane_drops != expected_total) begin
      fail($sformatf("%0d delivered and %0d dropped at ports out of service, %0d expected", delivered, lane_drops,
                     expected_total));
    end
    if (eps_drop_events != lane_drops) begin
      fail($sformatf("port scheduler counted %0d drops, %0d copies were dropped", eps_drop_events, lane_drops));
    end
    if (status.total_slots != 0) fail($sformatf("%0d slots still allocated after drain", status.total_slots));
    if (owned_count != 0) fail($sformatf("%0d slots never freed", owned_count));
    if (queue_read.nonempty != '0) fail("queues not empty after drain");
    for (int port = 0; port < NUM_LANES; port++) begin
      if (out_id[port] >= 0 || port_order[port].size() != 0) fail($sformatf("port %0d still holds packets", port));
    end
  endtask

  task automatic finish_phase(string name);
    if (phase_errors == 0) begin
      phases_passed++;
      $display("PASS %s: %0d packets delivered, %0d dropped, %0d cells admitted, peak %0d slots, %0d stall cycles",
               name, delivered, dropped, admitted, max_owned, stall_cycles);
    end else begin
      phases_failed++;
      $display("FAIL %s: %0d errors", name, phase_errors);
    end
    phase_errors = 0;
  endtask

  // Mixed random traffic with one cell size and breakout
  task automatic run_traffic(string name, logic [6:0] breakout, cell_size_e size, int unsigned count);
    $display("Phase %s", name);
    set_defaults();
    reset_and_start(breakout, 8'hff, size);
    gen_remaining = count;
    drain(name, 400000);
    finish_phase(name);
  endtask

  // Fill the buffer with the output held, then release it
  task automatic fill_then_release(string name, int unsigned count, int unsigned fill_limit);
    int unsigned waited;
    hold_output = 1'b1;
    gen_remaining = count;
    waited = 0;
    while ((gen_remaining != 0 || open_packets != 0 || complete_queue.size() != 0 || link_writes.size() != 0 ||
            enqueue_wait.size() != 0) && waited < fill_limit) begin
      @(posedge clk);
      waited++;
    end
    $display("  %s: filled %0d slots in %0d cycles", name, owned_count, waited);
    hold_output = 1'b0;
  endtask

  // Share of a port's pops, per class, while every class waited
  task automatic check_class_shares(int unsigned port, logic [7:0] classes, real tolerance);
    int unsigned weight_sum;
    weight_sum = 0;
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      if (classes[tclass])
        weight_sum += (cfg.eps_class_weight[tclass*8+:8] == 0) ? 1 : cfg.eps_class_weight[tclass*8+:8];
    end
    if (full_pops[port] < 200) fail($sformatf("only %0d pops with every class waiting", full_pops[port]));
    for (int tclass = 0; tclass < NUM_CLASSES; tclass++) begin
      real expected;
      real share;
      int unsigned weight;
      weight = (cfg.eps_class_weight[tclass*8+:8] == 0) ? 1 : cfg.eps_class_weight[tclass*8+:8];
      expected = classes[tclass] ? real'(weight) / real'(weight_sum) : 0.0;
      share = real'(full_pops_by_class[port][tclass]) / real'(full_pops[port]);
      $display("  port %0d class %0d: share %.3f, expected %.3f", port, tclass, share, expected);
      total_checks++;
      if (share > expected + tolerance || share < expected - tolerance) begin
        fail($sformatf("class %0d share %.3f, expected %.3f", tclass, share, expected));
      end
    end
  endtask

  // Buffer exhaustion with the host output held
  task automatic run_exhaustion();
    string name;
    name = "free_list_exhaustion";
    $display("Phase %s", name);
    set_defaults();
    reset_and_start(7'b0000001, 8'hff, CELL_SIZE_128);
    gen_min_bytes = 512;
    gen_max_bytes = 2048;
    gen_big_percent = 0;
    hold_output = 1'b1;
    ecell_ready_percent = 100;
    link_valid_percent = 100;
    gen_remaining = 2600;
    repeat (500) @(posedge clk);
    begin
      int unsigned start_count;
      start_count = admitted;
      repeat (2000) @(posedge clk);
      $display("  %s: %0d cells admitted in 2000 cycles", name, admitted - start_count);
      total_checks++;
      if (admitted - start_count < 1960) fail($sformatf("admission below one cell per cycle"));
    end
    ecell_ready_percent = 85;
    link_valid_percent  = 50;
    while (stall_cycles < 2000 && cycle < CYCLE_LIMIT) @(posedge clk);
    $display("  %s: %0d slots held, admission stalled for %0d cycles", name, owned_count, stall_cycles);
    total_checks++;
    if (max_owned + 2 < EGR_SLOTS) fail($sformatf("stall with only %0d slots handed out", max_owned));
    if (status.total_slots != ECOUNT_W'(EGR_SLOTS)) fail($sformatf("occupancy %0d at stall", status.total_slots));
    hold_output = 1'b0;
    drain(name, 400000);
    finish_phase(name);
  endtask

  // Pause per class with strict and weighted classes over a breakout mix
  task automatic run_pause();
    string name;
    name = "pause_strict_wrr_mix";
    $display("Phase %s", name);
    set_defaults();
    strict_setting = 8'b1000_0001;
    weight_setting = {8'd3, 8'd1, 8'd4, 8'd0, 8'd2, 8'd5, 8'd1, 8'd2};
    reset_and_start(7'b0001011, 8'hff, CELL_SIZE_192);
    pause_enabled = 1'b1;
    pause_toggle_per_mille = 4;
    tready_percent = 60;
    gen_remaining = 2500;
    while (gen_remaining != 0) @(posedge clk);
    pause_enabled = 1'b0;
    drain(name, 400000);
    finish_phase(name);
  endtask

  // Weighted shares of one port with every class backlogged
  task automatic run_wrr_shares();
    string name;
    name = "wrr_shares";
    $display("Phase %s", name);
    set_defaults();
    weight_setting = {8'd8, 8'd7, 8'd6, 8'd5, 8'd4, 8'd3, 8'd2, 8'd1};
    reset_and_start(7'b0000000, 8'hff, CELL_SIZE_256);
    gen_min_bytes = 300;
    gen_max_bytes = 300;
    gen_big_percent = 0;
    gen_drop_percent = 0;
    tready_percent = 100;
    fill_then_release(name, 2400, 200000);
    drain(name, 400000);
    check_class_shares(0, 8'hff, 0.02);
    finish_phase(name);
  endtask

  // Strict classes ahead of weighted ones
  task automatic run_strict();
    string name;
    name = "strict_priority";
    $display("Phase %s", name);
    set_defaults();
    strict_setting = 8'b1000_0100;
    weight_setting = {8'd1, 8'd1, 8'd3, 8'd1, 8'd2, 8'd1, 8'd1, 8'd1};
    reset_and_start(7'b0000001, 8'hff, CELL_SIZE_128);
    gen_min_bytes   = 64;
    gen_max_bytes   = 700;
    gen_big_percent = 0;
    tready_percent  = 90;
    fill_then_release(name, 2000, 200000);
    drain(name, 400000);
    for (int port = 0; port < NUM_LANES; port += 4) begin
      $display("  port %0d pops by class: %0d %0d %0d %0d %0d %0d %0d %0d", port, pops_by_class[port][0],
               pops_by_class[port][1], pops_by_class[port][2], pops_by_class[port][3], pops_by_class[port][4],
               pops_by_class[port][5], pops_by_class[port][6], pops_by_class[port][7]);
    end
    finish_phase(name);
  endtask

  // Beat shares of ports in proportion to their lanes, over a window that starts settle cycles after release
  task automatic check_port_shares(logic [6:0] breakout, int unsigned settle, int unsigned window);
    int unsigned lanes_total;
    repeat (settle) @(posedge clk);
    window_open = 1'b1;
    repeat (window) @(posedge clk);
    window_open = 1'b0;
    lanes_total = 0;
    foreach (port_list[index]) lanes_total += 1 << port_width_log2(breakout, LANE_W'(port_list[index]));
    foreach (port_list[index]) begin
      real share;
      real expected;
      int unsigned port;
      port = port_list[index];
      share = real'(beats_by_port[port]) / real'(window_beats);
      expected = real'(1 << port_width_log2(breakout, LANE_W'(port))) / real'(lanes_total);
      $display("  port %0d: %0d beats, share %.3f, expected %.3f", port, beats_by_port[port], share, expected);
      total_checks++;
      if (share > expected + 0.02 || share < expected - 0.02) fail($sformatf("port %0d share %.3f", port, share));
    end
    $display("  %0d beats in %0d cycles", window_beats, window);
    total_checks++;
    if (window_beats < window * 97 / 100) fail($sformatf("only %0d beats in %0d cycles", window_beats, window));
  endtask

  // Mixed traffic backlogged on every port
  task automatic run_port_shares(string name, logic [6:0] breakout, logic [7:0] lane_enable);
    $display("Phase %s", name);
    set_defaults();
    reset_and_start(breakout, lane_enable, CELL_SIZE_256);
    gen_min_bytes = 4096;
    gen_max_bytes = 4096;
    gen_big_percent = 0;
    gen_drop_percent = 0;
    tready_percent = 100;
    fill_then_release(name, 40 * port_list.size(), 200000);
    check_port_shares(breakout, 0, 1200);
    drain(name, 400000);
    finish_phase(name);
  endtask

  // Equal backlogs of class 0 unicast packets of one size toward every port
  task automatic run_port_backlog_shares(string name, logic [6:0] breakout, cell_size_e size, int unsigned bytes,
                                         int unsigned per_port, bit last_port_first);
    $display("Phase %s", name);
    set_defaults();
    reset_and_start(breakout, 8'hff, size);
    gen_min_bytes = bytes;
    gen_max_bytes = bytes;
    gen_big_percent = 0;
    gen_drop_percent = 0;
    gen_mc_percent = 0;
    class_mask = 8'b0000_0001;
    gen_ports_in_turn = 1'b1;
    gen_last_port_first = last_port_first;
    tready_percent = 100;
    fill_then_release(name, per_port * port_list.size(), 200000);
    check_port_shares(breakout, 40, 400);
    drain(name, 400000);
    finish_phase(name);
  endtask

  // Back-to-back packets on one port with the bus always ready
  task automatic run_throughput(string name, cell_size_e size, int unsigned bytes, int unsigned count);
    int unsigned beats_per_packet;
    int unsigned window;
    $display("Phase %s", name);
    set_defaults();
    reset_and_start(7'b0000000, 8'hff, size);
    gen_min_bytes = bytes;
    gen_max_bytes = bytes;
    gen_big_percent = 0;
    gen_drop_percent = 0;
    tready_percent = 100;
    fill_then_release(name, count, 200000);
    window = 1000;
    window_open = 1'b1;
    repeat (window) @(posedge clk);
    window_open = 1'b0;
    beats_per_packet = (bytes + HOST_BYTES - 1) / HOST_BYTES;
    $display("  %0d-byte packets: %0d beats in %0d cycles, %.1f Gb/s of packet data at 533 MHz", bytes, window_beats,
             window, real'(window_beats) / real'(beats_per_packet) * real'(bytes) * 8.0 * 0.533 / real'(window));
    total_checks++;
    if (window_beats < window * 97 / 100) fail($sformatf("only %0d beats in %0d cycles", window_beats, window));
    drain(name, 400000);
    finish_phase(name);
  endtask

  // One queue of single-beat packets, popped back to back
  task automatic run_one_queue();
    string name;
    int unsigned window;
    name = "one_queue_back_to_back";
    $display("Phase %s", name);
    set_defaults();
    class_mask = 8'b0010_0000;
    reset_and_start(7'b0000000, 8'hff, CELL_SIZE_128);
    gen_min_bytes = 64;
    gen_max_bytes = 128;
    gen_big_percent = 0;
    gen_drop_percent = 0;
    tready_percent = 100;
    fill_then_release(name, 3000, 200000);
    window = 1000;
    window_follow_pops = 0;
    window_open = 1'b1;
    repeat (window) @(posedge clk);
    window_open = 1'b0;
    $display("  %0d beats and %0d pops following a pop of the same queue in %0d cycles", window_beats,
             window_follow_pops, window);
    total_checks += 2;
    if (window_beats < window * 97 / 100) fail($sformatf("only %0d beats in %0d cycles", window_beats, window));
    if (window_follow_pops < window * 95 / 100) fail($sformatf("only %0d back-to-back pops", window_follow_pops));
    drain(name, 400000);
    finish_phase(name);
  endtask

  // Full buffer refilled while the transmit side reads the sub-bank that holds the only free slots
  task automatic run_full_read_subbank();
    string name;
    int unsigned held_before;
    name = "full_buffer_read_subbank";
    $display("Phase %s", name);
    set_defaults();
    reset_and_start(7'b0000000, 8'hff, CELL_SIZE_256);
    gen_min_bytes = 1024;
    gen_max_bytes = 2048;
    gen_big_percent = 0;
    gen_drop_percent = 0;
    ecell_ready_percent = 100;
    link_valid_percent = 100;
    tready_percent = 100;
    hold_output = 1'b1;
    gen_remaining = 4000;
    while (stall_cycles < 200 && cycle < CYCLE_LIMIT) @(posedge clk);
    $display("  %s: %0d slots held with the output stopped", name, owned_count);
    total_checks++;
    if (status.total_slots != ECOUNT_W'(EGR_SLOTS)) fail($sformatf("occupancy %0d when full", status.total_slots));
    held_before = cover_busy_only;
    hold_output = 1'b0;
    repeat (3000) @(posedge clk);
    $display("  %s: %0d cycles with free slots only in a sub-bank being read", name, cover_busy_only - held_before);
    total_checks++;
    if (cover_busy_only == held_before) fail("free slots never confined to the sub-bank being read");
    drain(name, 400000);
    finish_phase(name);
  endtask

  // Multicast packets read by several ports with their beats interleaved
  task automatic run_multicast(string name, logic [6:0] breakout, cell_size_e size);
    int unsigned interleaved_before;
    int unsigned forward_before;
    int unsigned step_before;
    $display("Phase %s", name);
    set_defaults();
    reset_and_start(breakout, 8'hff, size);
    gen_mc_percent = 100;
    gen_min_bytes = 300;
    gen_max_bytes = 3000;
    gen_big_percent = 2;
    tready_percent = 90;
    interleaved_before = cover_mc_interleave;
    forward_before = cover_count_forward;
    gen_remaining = 1200;
    drain(name, 400000);
    $display("  %s: %0d beats following a beat of the same packet on another port, %0d read counts forwarded",
             name, cover_mc_interleave - interleaved_before, cover_count_forward - forward_before);

    // Offer packets to two ports of one lane one at a time, so that both read each packet in step
    step_before = cover_count_forward;
    port_list = '{0, 1};
    gen_mc_empty_percent = 0;
    gen_drop_percent = 0;
    for (int packet = 0; packet < 16; packet++) begin
      gen_remaining = 1;
      drain(name, 400000);
    end
    $display("  %s: %0d read counts forwarded with packets offered one at a time", name,
             cover_count_forward - step_before);
    total_checks += 2;
    if (cover_mc_interleave == interleaved_before) fail("no beat-interleaved multicast copies");
    if (cover_count_forward == forward_before) fail("no read count taken from the previous write");
    finish_phase(name);
  endtask

  // Lossy multicast dropped and congestion raised above the class thresholds, lossless multicast kept
  task automatic run_multicast_admission();
    string name;
    name = "multicast_admission";
    $display("Phase %s", name);
    set_defaults();
    class_mask = 8'b0100_0010;
    reset_and_start(7'b0000011, 8'hff, CELL_SIZE_128);
    cfg.lossless <= 8'b0100_0000;
    cfg.eoq_mc_drop_threshold <= ECOUNT_W'(400);
    cfg.eoq_mc_congestion_threshold <= ECOUNT_W'(250);
    @(posedge clk);
    gen_mc_percent = 100;
    gen_mc_empty_percent = 0;
    gen_drop_percent = 0;
    gen_min_bytes = 300;
    gen_max_bytes = 1500;
    gen_big_percent = 0;
    drops_required = 0;
    keeps_required = 0;
    admission_open_calls = 0;
    congestion_checks = 0;
    admission_check = 1'b1;
    fill_then_release(name, 700, 200000);
    admission_check = 1'b0;
    $display("  %s: %0d drops and %0d keeps required, %0d left to the unit, class 1 dropped %0d cells", name,
             drops_required, keeps_required, admission_open_calls, mc_dropped_cells[1]);
    total_checks += 3;
    if (drops_required == 0) fail("no multicast packet had to be dropped");
    if (keeps_required == 0) fail("no multicast packet had to be kept");
    if (mc_dropped_cells[6] != 0) fail("lossless multicast dropped");
    drain(name, 400000);
    total_checks++;
    if (mc_congested != '0) fail($sformatf("congestion %b left after drain", mc_congested));
    finish_phase(name);
  endtask

  // Breakout change on a drained lane group beside a loaded port
  task automatic run_breakout_change();
    string name;
    int unsigned waited;
    name = "breakout_change_beside_load";
    $display("Phase %s", name);
    set_defaults();
    reset_and_start(7'b0000001, 8'hff, CELL_SIZE_192);
    gen_remaining = 600;
    while (gen_remaining != 0) @(posedge clk);
    port_list.delete();
    port_list.push_back(4);
    gen_remaining = 4000;
    waited = 0;
    while (delivered_by_port[0] != generated_by_port[0] && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    $display("  %s: lanes 0 to 3 drained after %0d cycles, %0d packets of port 4 waiting", name, waited,
             generated_by_port[4] - delivered_by_port[4]);
    total_checks++;
    if (generated_by_port[4] - delivered_by_port[4] < 20) fail("port 4 not loaded during the change");
    cfg.breakout <= 7'b0011011;
    @(posedge clk);
    port_list.delete();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (port_of_lane(7'b0011011, LANE_W'(lane)) == LANE_W'(lane)) port_list.push_back(lane);
    end
    gen_remaining += 1500;
    drain(name, 400000);
    for (int lane = 0; lane < 4; lane++) begin
      total_checks++;
      if (delivered_by_port[lane] == 0) fail($sformatf("new port %0d carried nothing", lane));
    end
    finish_phase(name);
  endtask

  // Whether a packet toward one of the lanes has not yet reached the queues
  function automatic bit lanes_in_flight(logic [NUM_LANES-1:0] lanes);
    foreach (pkt_lanes[id]) begin
      if ((pkt_lanes[id] & lanes) != '0 && pkt_received[id] < pkt_cells[id]) return 1'b1;
    end
    foreach (complete_queue[index]) if ((pkt_lanes[complete_queue[index]] & lanes) != '0) return 1'b1;
    foreach (link_writes[index]) begin
      if (link_writes[index].id >= 0 && (pkt_lanes[link_writes[index].id] & lanes) != '0) return 1'b1;
    end
    foreach (enqueue_wait[index]) if ((pkt_lanes[enqueue_wait[index]] & lanes) != '0) return 1'b1;
    foreach (copies_due[index]) if (lanes[copies_due[index].lane]) return 1'b1;

    // Count a packet enqueued too recently for the busy bits to show it
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lanes[lane] && cycle <= lane_enqueued[lane] + BUSY_LATENCY) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Change the lane settings while no packet is between reassembly and its queues
  task automatic change_lanes(logic [6:0] breakout, logic [7:0] lane_enable);
    hold_enqueue = 1'b1;
    @(posedge clk);
    while (enqueue_valid || copies_due.size() != 0 || u_eoq.u_replicate.lookup || u_eoq.u_replicate.copying) begin
      @(posedge clk);
    end
    cfg.breakout    <= breakout;
    cfg.lane_enable <= lane_enable;
    repeat (3) @(posedge clk);
    hold_enqueue = 1'b0;
  endtask

  // Lane group taken out with packets toward it queued, then back as one port, with packets toward
  // its former first lanes still arriving
  task automatic run_lane_group_out_and_back();
    string name;
    int unsigned queued;
    int unsigned waited;
    int unsigned drops_before;
    int unsigned stale_drops;
    int unsigned sent_before;
    name = "lane_group_out_and_back";
    $display("Phase %s", name);
    set_defaults();
    reset_and_start(7'b1111111, 8'hff, CELL_SIZE_128);
    tready_percent = 25;
    gen_remaining = 1400;
    while (gen_remaining > 500) @(posedge clk);

    // Stop traffic toward lanes 0 to 3, then clear their first lanes with packets still queued
    port_list = '{4, 5, 6, 7};
    change_lanes(7'b1111111, 8'hf0);
    queued = 0;
    for (int queue = 0; queue < 4 * NUM_CLASSES; queue++) queued += model_packets[queue];
    $display("  %s: group taken out with %0d packets in its queues", name, queued);
    total_checks++;
    if (queued < 10) fail($sformatf("only %0d packets queued toward the group when it was taken out", queued));
    tready_percent = 75;

    // Wait for the busy bits of the group, as software does
    waited = 0;
    while ((lanes_busy[3:0] != '0 || lanes_in_flight(8'h0f)) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    repeat (100) @(posedge clk);
    $display("  %s: group drained %0d cycles after it was taken out, %0d copies dropped", name, waited,
             eps_drop_events);
    total_checks += 4;
    if (waited >= 200000) fail("busy bits of the group never cleared");

    // Count the copies that the group dropped, since no later beat of those ports shows them
    for (int port = 0; port < 4; port++) begin
      while (port_order[port].size() != 0 && copy_droppable.exists(port_order[port][0] * NUM_LANES + port)) begin
        void'(port_order[port].pop_front());
        lane_drops++;
        lane_drops_by_port[port]++;
      end
      if (port_order[port].size() != 0 || out_id[port] >= 0) fail($sformatf("port %0d still holds packets", port));
    end
    if (eps_drop_events != lane_drops) begin
      fail($sformatf("port scheduler counted %0d drops, %0d copies were dropped", eps_drop_events, lane_drops));
    end
    if (eps_drop_events == 0) fail("no packet toward the group dropped");
    for (int queue = 0; queue < 4 * NUM_CLASSES; queue++) begin
      if (model_packets[queue] != 0 || model_slots[queue] != 0) begin
        fail($sformatf("queue %0d holds %0d packets and %0d slots with the busy bits clear", queue,
                       model_packets[queue], model_slots[queue]));
      end
    end

    // Make the group one 200G port, then send packets toward its former first lanes
    change_lanes(7'b1100101, 8'hf1);
    drops_before = lane_drops_by_port[1] + lane_drops_by_port[2] + lane_drops_by_port[3];
    sent_before  = delivered_by_port[1] + delivered_by_port[2] + delivered_by_port[3];
    gen_mc_percent = 0;
    port_list = '{1, 2, 3};
    gen_remaining = 60;
    while (gen_remaining != 0) @(posedge clk);
    gen_mc_percent = 10;
    port_list = '{0, 4, 5, 6, 7};
    gen_remaining = 800;
    drain(name, 400000);
    stale_drops = lane_drops_by_port[1] + lane_drops_by_port[2] + lane_drops_by_port[3] - drops_before;
    $display("  %s: %0d copies dropped in all, %0d toward former first lanes, latest start %0d cycles", name,
             lane_drops, stale_drops, late_drop_start_max);
    total_checks += 3;
    if (stale_drops < 40) fail($sformatf("only %0d packets toward former first lanes dropped", stale_drops));
    if (delivered_by_port[1] + delivered_by_port[2] + delivered_by_port[3] != sent_before) begin
      fail("a packet left on a lane that is not a first lane");
    end
    if (delivered_by_port[0] == 0) fail("the new port carried nothing");
    finish_phase(name);
  endtask

  // Reset in mid-traffic, with cells offered from the first cycle after reset
  task automatic run_reset_in_traffic();
    $display("Phase reset_in_traffic");
    set_defaults();
    reset_and_start(7'b0000011, 8'hff, CELL_SIZE_192);
    gen_remaining = 3000;
    repeat (3000) @(posedge clk);
    $display("  reset with %0d slots held", owned_count);
    set_defaults();
    reset_and_start(7'b0000111, 8'hff, CELL_SIZE_128, 1'b1);
    gen_remaining = 1000;
    drain("reset_in_traffic", 400000);
    finish_phase("reset_in_traffic");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_eoq: seed %0d", seed);
    cycle = 0;
    pause_seen = '0;
    output_stalls = 0;
    returns_seen = 0;
    late_start_max = 0;
    late_drop_start_max = 0;
    hold_enqueue = 1'b0;
    serving_model = '0;
    cover_pop_follows = 0;
    admission_check = 1'b0;
    cover_busy_only = 0;
    window_follow_pops = 0;
    cover_pop_forward = 0;
    cover_walk_yield = 0;
    cover_need_read = 0;
    cover_third_read = 0;
    cover_two_frees = 0;
    cover_crossing = 0;
    cover_reorder_stall = 0;
    cover_prefetch_full = 0;
    cover_giveback_empty = 0;
    cover_giveback_linked = 0;
    foreach (cover_giveback_started[port]) cover_giveback_started[port] = 0;
    phases_passed = 0;
    phases_failed = 0;
    phase_errors = 0;
    total_checks = 0;
    pause_in = '0;
    tready = 1'b0;
    set_defaults();

    run_traffic("cells_128_4x100", 7'b0000111, CELL_SIZE_128, 1500);
    run_traffic("cells_192_8x50", 7'b1111111, CELL_SIZE_192, 1500);
    run_traffic("cells_256_1x400", 7'b0000000, CELL_SIZE_256, 1500);
    run_exhaustion();
    run_pause();
    run_wrr_shares();
    run_strict();
    run_port_shares("port_shares_mix", 7'b0001011, 8'hff);
    run_port_shares("port_shares_8x50_masked", 7'b1111111, 8'b1011_0111);
    run_port_backlog_shares("port_shares_128_4_2_2", 7'b0000101, CELL_SIZE_128, MAX_PACKET, 4, 1'b0);
    run_port_backlog_shares("port_shares_128_4_2_2_last_first", 7'b0000101, CELL_SIZE_128, MAX_PACKET, 4, 1'b1);
    run_port_backlog_shares("port_shares_128_4_2_1_1", 7'b1000101, CELL_SIZE_128, MAX_PACKET, 4, 1'b0);
    run_port_backlog_shares("port_shares_128_4_2_1_1_last_first", 7'b1000101, CELL_SIZE_128, MAX_PACKET, 4, 1'b1);
    run_port_backlog_shares("port_shares_128_1500_4_1_1_1_1", 7'b1100101, CELL_SIZE_128, 1500, 24, 1'b0);
    run_port_backlog_shares("port_shares_192_4_2_1_1", 7'b1000101, CELL_SIZE_192, MAX_PACKET, 4, 1'b0);
    run_port_backlog_shares("port_shares_one_beat_4_2_2", 7'b0000101, CELL_SIZE_128, 64, 300, 1'b0);
    run_port_backlog_shares("port_shares_one_beat_4_2_1_1", 7'b1000101, CELL_SIZE_128, 64, 300, 1'b0);
    run_throughput("throughput_128_64", CELL_SIZE_128, 64, 3000);
    run_throughput("throughput_128_256", CELL_SIZE_128, 256, 2000);
    run_throughput("throughput_192_257", CELL_SIZE_192, 257, 2000);
    run_throughput("throughput_256_1500", CELL_SIZE_256, 1500, 600);
    run_throughput("throughput_128_1500", CELL_SIZE_128, 1500, 600);
    run_one_queue();
    run_multicast("multicast_8x50", 7'b1111111, CELL_SIZE_128);
    run_multicast("multicast_mixed_192", 7'b0001011, CELL_SIZE_192);
    run_multicast_admission();
    run_full_read_subbank();
    run_breakout_change();
    run_lane_group_out_and_back();
    run_reset_in_traffic();

    $display("Corner cases");
    report_cover("back-to-back pops of one queue", cover_pop_follows);
    report_cover("free slots only in a sub-bank being read", cover_busy_only);
    report_cover("multicast copies interleaved by beat", cover_mc_interleave);
    report_cover("read count forwarded from the previous write", cover_count_forward);
    report_cover("multicast packet with no local port freed", cover_mc_unread);
    report_cover("append behind the packet being popped", cover_pop_forward);
    report_cover("chain walker yielding to host frees", cover_walk_yield);
    report_cover("link read two cells ahead", cover_need_read);
    report_cover("link read three cells ahead", cover_third_read);
    report_cover("two slots freed by one beat", cover_two_frees);
    report_cover("beat crossing a slot boundary", cover_crossing);
    report_cover("admission held by reorder", cover_reorder_stall);
    report_cover("port prefetch full", cover_prefetch_full);
    report_cover("packet handed back to an empty queue", cover_giveback_empty);
    report_cover("packet handed back in front of waiting packets", cover_giveback_linked);
    report_cover("started packet handed back before its first beat", cover_giveback_started.sum());
    $display("  latest start after pause: %0d cycles", late_start_max);
    $display("%0d checks", total_checks);
    $display("%0d passed, %0d failed", phases_passed, phases_failed);
    $finish;
  end

endmodule

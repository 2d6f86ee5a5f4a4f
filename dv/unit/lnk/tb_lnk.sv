// Link layer unit testbench

`timescale 1ns / 1ps

module tb_lnk;
  import bvx_pkg::*;

  import "DPI-C" function int unsigned ref_crc32(
    input int unsigned crc,
    input bit [127:0] beat
  );
  import "DPI-C" function int unsigned ref_hec(input bit [127:0] beat);

  localparam int unsigned RX_CELLS = 64;
  localparam int unsigned XOFF_LEVEL = 40;
  localparam int unsigned XON_LEVEL = 48;
  localparam longint WATCHDOG_CYCLES = 400000;

  // Channel outcomes from the acceptance rules
  typedef enum int {
    OUT_DATA,
    OUT_CONTROL,
    OUT_REACH,
    OUT_IDLE,
    OUT_MISROUTE,
    OUT_BAD_HEADER,
    OUT_EPOCH
  } outcome_e;

  // Channel faults
  typedef enum int {
    FAULT_NONE,
    FAULT_HEADER_BIT,
    FAULT_PAYLOAD_BIT,
    FAULT_TRAILER_BIT,
    FAULT_DROP_BEAT,
    FAULT_BIT_SLIP
  } fault_e;

  class data_cell;
    cell_header_t              header;
    logic         [SLOT_W-1:0] data;
    bit                        maybe_lost;
    logic         [      15:0] epoch;
  endclass

  class control_cell;
    int                   peer;
    message_t             messages[$];
    logic [RESTART_W-1:0] epoch;
  endclass

  class message_item;
    peer_message_t item;
    bit            maybe_lost;
  endclass

  class wire_cell;
    logic   [LINK_W-1:0] beats       [$];
    longint              ready_cycle;
    bit                  carries_pause;
  endclass

  class reach_item;
    int                      plane;
    logic [NUM_ADAPTERS-1:0] adapters;
  endclass

  logic                     clk;
  logic                     rst_n;
  config_t                  cfg;
  longint                   cycle;

  // PCS pins
  logic        [LINK_W-1:0] pcs_tx_data;
  logic                     pcs_tx_valid;
  logic                     pcs_tx_ready;
  logic        [LINK_W-1:0] pcs_rx_data;
  logic                     pcs_rx_valid;
  logic                     pcs_block_lock;
  lnk_events_t              events;
  logic                     pause_send;
  logic [NUM_CLASSES-1:0]   pause_classes;
  logic [NUM_CLASSES-1:0]   pause_received;
  logic [NUM_CLASSES-1:0]   pause_id;

  bvx_link_tx_if tx_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_link_rx_if rx_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_msg_if msg_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bvx_link_health_if health_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Restart messages from the handshake unit stay idle, and the records are set by the epoch test
  bvx_msg_if restart_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [NUM_ADAPTERS-1:0][RESTART_W-1:0] peer_number;
  logic [NUM_ADAPTERS-1:0]                peer_recorded;

  assign restart_if.valid   = 1'b0;
  assign restart_if.message = '0;

  bvx_lnk #(
      .LINK_INDEX(0)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .pcs_tx_data(pcs_tx_data),
      .pcs_tx_valid(pcs_tx_valid),
      .pcs_tx_ready(pcs_tx_ready),
      .pcs_rx_data(pcs_rx_data),
      .pcs_rx_valid(pcs_rx_valid),
      .pcs_block_lock(pcs_block_lock),
      .pause_send(pause_send),
      .pause_classes(pause_classes),
      .pause_received(pause_received),
      .tx(tx_if.link),
      .rx(rx_if.link),
      .msg_out(msg_if.source),
      .restart(restart_if.sink),
      .peer_number(peer_number),
      .peer_recorded(peer_recorded),
      .health(health_if.link),
      .events(events)
  );

  // Knobs set by the tests
  int                       spray_budget;
  int                       spray_percent;
  int                       spray_min_length;
  int                       spray_max_length;
  int                       spray_misroute_percent;
  int                       spray_source;
  int                       message_budget;
  int                       message_percent;
  int                       message_peers          [$];
  int                       pcs_ready_percent;
  int                       rx_ready_percent;
  int                       msg_ready_percent;
  int                       rx_gap_percent;
  int                       channel_delay;
  bit                       loopback;
  int                       fault_percent;
  fault_e                   fault_kind;
  bit                       flush_mode;
  bit                       trace;
  int                       pause_percent;

  // Multicast pause requests not yet seen on the wire, and pause cells not yet delivered
  longint                   pause_cycles           [$];
  logic [NUM_CLASSES-1:0]   pause_sets             [$];
  longint                   pause_headers          [$];
  bit                       pause_short            [$];
  logic [NUM_CLASSES-1:0]   expect_pause           [$];
  bit                       expect_pause_lost      [$];
  int                       pause_cells;
  int                       pause_extracted;
  int                       pause_delivered;
  longint                   pause_tx_worst;
  longint                   pause_rx_worst;

  // Scoreboards
  data_cell                 expect_tx_data         [$];
  control_cell              expect_tx_control      [$];
  data_cell                 expect_rx_data         [$];
  message_item              expect_messages        [$];
  reach_item                expect_reach           [$];
  wire_cell                 channel                [$];
  int                       channel_index;
  bit                       taint_next;
  bit                       hunting;

  // Reference packer
  bit                       pack_open;
  int                       pack_peer;
  longint                   pack_cycle;
  control_cell              pack_cell;

  // Transmit parser
  logic        [LINK_W-1:0] parse_beats            [$];
  int                       parse_need;
  longint                   last_header_cycle;
  longint                   header_cycle;
  bit                       messages_maybe_lost;
  longint                   idle_gap_min;
  longint                   idle_gap_max;
  int                       idle_cells;
  int                       beats_since_xoff;
  int                       max_xoff_beats;

  // Plane xoff window as seen on the receive pins, and data starts on the transmit pins
  bit                       xoff_window;
  longint                   xoff_header_cycle;
  bit                       tx_beat_held;
  int                       late_data_starts;
  int                       control_in_xoff;

  // Counts
  int                       errors;
  int                       test_errors;
  int                       tests_passed;
  int                       tests_failed;
  int                       count_cell_out;
  int                       count_cell_in;
  int                       count_hec;
  int                       count_crc;
  int                       count_misrouted;
  int                       count_msg_dropped;
  int                       count_flushed;
  int                       count_epoch_cells;
  int                       count_epoch_messages;
  int                       expect_epoch_cells;
  int                       expect_epoch_messages;
  int                       parsed_cells;
  int                       parsed_data;
  int                       parsed_control;
  int                       delivered_data;
  int                       delivered_messages;
  int                       lost_data;
  int                       lost_messages;
  int                       expect_cell_in_min;
  int                       expect_cell_in_max;
  int                       expect_misrouted_min;
  int                       expect_misrouted_max;
  int                       expect_hec_min;
  int                       expect_hec_max;
  int                       expect_crc_min;
  int                       expect_crc_max;
  int                       closed_control;
  int                       accepted_data;
  bit                       saw_local_xoff;
  int                       reach_seen;

  // Sprayer and message driver state
  bit                       spray_pending;
  bit                       message_pending;

  // Report a mismatch
  function automatic void fail(string text);
    errors++;
    test_errors++;
    if (test_errors <= 10) $display("[tb_lnk] cycle %0d ERROR %s", cycle, text);
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[tb_lnk] watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
      $finish;
    end
  end

  // Receiver number the link takes for a peer as a cell or message enters
  function automatic logic [RESTART_W-1:0] held_number(logic [ADAPTER_W-1:0] peer);
    return (cfg.restart_enable && peer_recorded[peer]) ? peer_number[peer] : '0;
  endfunction

  // Epoch a sent header must carry, from the records and the own restart number
  function automatic logic [15:0] expected_epoch(cell_header_t header);
    logic [RESTART_W-1:0] held;
    held = peer_recorded[header.dst_adapter] ? peer_number[header.dst_adapter] : '0;
    if (!cfg.restart_enable) return '0;
    case (header.cell_type)
      CELL_UNICAST, CELL_CONTROL: return {cfg.restart_number, held};
      CELL_MULTICAST, CELL_MC_CONTROL: return {cfg.restart_number, 8'h00};
      default: return '0;
    endcase
  endfunction

  // Whether a received header matches the record of its source
  function automatic bit epoch_matches(cell_header_t header);
    if (!cfg.restart_enable) return 1'b1;
    if (!peer_recorded[header.src_adapter] || peer_number[header.src_adapter] != header.reserved[15:8])
      return 1'b0;
    return (header.cell_type == CELL_MULTICAST) || (header.reserved[7:0] == cfg.restart_number);
  endfunction

  // Classify a wire cell by the acceptance rules, the epoch of a data cell first
  function automatic outcome_e classify(logic [LINK_W-1:0] beat);
    cell_header_t header;
    header = cell_header_t'(beat);
    if (ref_hec(beat) != 32'(header.hec) || header.length > CELL_LEN_W'(SLOT_BYTES))
      return OUT_BAD_HEADER;
    if ((header.cell_type == CELL_UNICAST || header.cell_type == CELL_MULTICAST) && !epoch_matches(header))
      return OUT_EPOCH;
    case (header.cell_type)
      CELL_UNICAST:
      return (header.length != 0 && header.dst_adapter == cfg.adapter_id) ? OUT_DATA : OUT_MISROUTE;
      CELL_MULTICAST: return (header.length != 0) ? OUT_DATA : OUT_MISROUTE;
      CELL_CONTROL:
      return (header.dst_adapter == cfg.adapter_id && header.length[3:0] == 0 && header.length != 0
              && header.length <= 128) ? OUT_CONTROL : OUT_MISROUTE;
      CELL_MC_CONTROL:
      return (header.length[3:0] == 0 && header.length != 0 && header.length <= 128) ? OUT_CONTROL
          : OUT_MISROUTE;
      CELL_REACH: return (header.length == 16) ? OUT_REACH : OUT_MISROUTE;
      CELL_IDLE: return (header.length == 0) ? OUT_IDLE : OUT_MISROUTE;
      default: return OUT_MISROUTE;
    endcase
  endfunction

  // Fill HEC and CRC of a cell built by the testbench
  function automatic void seal(wire_cell frame);
    int unsigned  crc;
    cell_header_t header;
    header = cell_header_t'(frame.beats[0]);
    header.hec = 16'(ref_hec(header));
    frame.beats[0] = header;
    crc = 0;
    for (int i = 0; i < frame.beats.size(); i++) crc = ref_crc32(crc, frame.beats[i]);
    frame.beats.push_back({96'h0, crc});
  endfunction

  // Queue a cell on the channel with its expected outcome
  function automatic void send_to_channel(wire_cell frame, fault_e fault);
    bit           lost;
    outcome_e     outcome;
    cell_header_t header;
    int           beats;
    int           flip_beat;
    int           flip_bit;
    lost = taint_next || (fault != FAULT_NONE);
    taint_next = (fault == FAULT_DROP_BEAT) || (fault == FAULT_BIT_SLIP);
    header = cell_header_t'(frame.beats[0]);
    outcome = classify(frame.beats[0]);
    beats = frame.beats.size();

    // Expected results
    if (outcome == OUT_BAD_HEADER) begin
      expect_hec_max++;
      if (!lost) expect_hec_min++;
    end else if (outcome == OUT_MISROUTE) begin
      expect_misrouted_max++;
      if (!lost) expect_misrouted_min++;
    end else if (outcome == OUT_EPOCH) begin
      expect_epoch_cells++;
    end else begin
      expect_cell_in_max++;
      if (!lost) expect_cell_in_min++;
    end
    if (outcome == OUT_DATA) begin
      data_cell item = new();
      item.header = header;
      item.data   = '0;
      for (int i = 1; i < beats - 1; i++) item.data[LINK_W*(i-1)+:LINK_W] = frame.beats[i];
      item.maybe_lost = lost;
      expect_rx_data.push_back(item);
    end else if (outcome == OUT_CONTROL) begin
      logic [NUM_CLASSES-1:0] classes;
      bit has_pause;
      classes = '0;
      has_pause = 1'b0;
      for (int i = 1; i < beats - 1; i++) begin
        message_item item = new();
        item.item.peer = header.src_adapter;
        item.item.message = frame.beats[i];
        item.maybe_lost = lost || messages_maybe_lost;
        if (header.cell_type == CELL_CONTROL && !epoch_matches(header)
            && item.item.message.msg_type != MSG_RESTART) begin
          expect_epoch_messages++;
        end else if (item.item.message.msg_type == MSG_MC_PAUSE) begin
          pause_extracted++;
          has_pause = 1'b1;
          classes |= item.item.message.total0[NUM_CLASSES-1:0];
        end else begin
          expect_messages.push_back(item);
        end
      end
      if (has_pause && classes != '0) begin
        expect_pause.push_back(classes);
        expect_pause_lost.push_back(lost);
        frame.carries_pause = 1'b1;
      end
    end else if (outcome == OUT_REACH && !lost) begin
      reach_item item = new();
      item.plane = int'(header.src_adapter) % NUM_PLANES;
      item.adapters = frame.beats[1];
      expect_reach.push_back(item);
    end

    // Apply the fault
    case (fault)
      FAULT_HEADER_BIT: begin
        flip_beat = 0;
        flip_bit  = $urandom_range(127, 16);
        frame.beats[flip_beat][flip_bit] ^= 1'b1;

        // A header passed over while hunting is not counted
        if (!hunting) expect_hec_min++;
        expect_hec_max++;
      end
      FAULT_PAYLOAD_BIT: begin
        flip_beat = (beats > 2) ? $urandom_range(beats - 2, 1) : 1;
        flip_bit  = (beats > 2) ? $urandom_range(127, 0) : $urandom_range(31, 0);
        frame.beats[flip_beat][flip_bit] ^= 1'b1;
        expect_crc_min++;
        expect_crc_max++;
      end
      FAULT_TRAILER_BIT: begin
        flip_beat = beats - 1;
        flip_bit  = $urandom_range(127, 0);
        frame.beats[flip_beat][flip_bit] ^= 1'b1;
        expect_crc_min++;
        expect_crc_max++;
      end
      FAULT_DROP_BEAT: begin
        frame.beats.delete($urandom_range(beats - 1, 1));
        expect_crc_max += 3;
        expect_hec_max += 3;
      end
      FAULT_BIT_SLIP: begin
        int shift = $urandom_range(127, 1);
        int first = $urandom_range(beats - 1, 0);
        for (int i = first; i < beats - 1; i++) begin
          frame.beats[i] = (frame.beats[i] >> shift) | (frame.beats[i+1] << (128 - shift));
        end
        frame.beats.delete(beats - 1);
        expect_crc_max += 3;
        expect_hec_max += 3;
      end
      default: ;
    endcase
    if (lost && fault == FAULT_NONE) begin
      expect_crc_max += 2;
      expect_hec_max += 2;
    end
    if (lost) begin
      expect_misrouted_max++;
    end
    hunting = (fault == FAULT_HEADER_BIT);
    frame.ready_cycle = cycle + longint'(channel_delay);
    channel.push_back(frame);
  endfunction

  // Close the reference packing cell
  function automatic void pack_close();
    if (pack_open) begin
      expect_tx_control.push_back(pack_cell);
      closed_control++;
    end
    pack_open = 1'b0;
  endfunction

  // Apply one accepted message to the reference packer
  function automatic void pack_accept(peer_message_t item);
    longint limit;
    limit = (cfg.lnk_pack_wait == 0) ? 1 : longint'(cfg.lnk_pack_wait);
    if (pack_open && int'(item.peer) == pack_peer && (cycle - pack_cycle) <= limit
        && pack_cell.messages.size() < MAX_CTL_MESSAGES && held_number(item.peer) == pack_cell.epoch) begin
      pack_cell.messages.push_back(item.message);
    end else begin
      if (pack_open) pack_close();
      pack_cell = new();
      pack_cell.peer = int'(item.peer);
      pack_cell.epoch = held_number(item.peer);
      pack_cell.messages.push_back(item.message);
      pack_open  = 1'b1;
      pack_peer  = int'(item.peer);
      pack_cycle = cycle;
    end
    if (pack_cell.messages.size() == MAX_CTL_MESSAGES) pack_close();
  endfunction

  // Check one whole cell seen on the transmit pins
  function automatic void check_tx_cell();
    cell_header_t header;
    int unsigned  crc;
    int           payload;
    wire_cell     frame;
    header = cell_header_t'(parse_beats[0]);
    payload = parse_beats.size() - 2;
    crc = 0;
    for (int i = 0; i <= payload; i++) crc = ref_crc32(crc, parse_beats[i]);
    if (parse_beats[payload+1] != {96'h0, crc}) begin
      fail($sformatf("transmit trailer %h, zlib crc32 %h", parse_beats[payload+1], crc));
    end
    if ((header.cell_type != CELL_UNICAST && header.cell_type != CELL_MULTICAST && header.cell_type != CELL_CONTROL)
        && header.reserved != expected_epoch(header))
      fail($sformatf("transmit epoch %h, expected %h", header.reserved, expected_epoch(header)));
    parsed_cells++;

    case (header.cell_type)
      CELL_UNICAST, CELL_MULTICAST: begin
        data_cell expected;
        parsed_data++;
        if (beats_since_xoff > max_xoff_beats) begin
          fail($sformatf("data cell sent %0d beats after peer xoff", beats_since_xoff));
        end
        while (expect_tx_data.size() != 0) begin
          expected = expect_tx_data.pop_front();
          if (!(flush_mode && expected.header.seq != header.seq)) break;
          expected = null;
        end
        if (expected == null) begin
          fail("unexpected data cell on transmit");
        end else begin
          cell_header_t compare;
          compare = expected.header;
          compare.xoff = header.xoff;
          compare.hec = header.hec;
          compare.reserved = expected.epoch;
          if (compare != header) fail($sformatf("data header %h expected %h", header, compare));
          if (payload != (int'(header.length) + 15) / 16) fail("data payload beat count");
          for (int b = 0; b < payload * 16; b++) begin
            logic [7:0] wire_byte;
            wire_byte = parse_beats[1+b/16][8*(b%16)+:8];
            if (b < int'(header.length)) begin
              if (wire_byte != expected.data[8*b+:8]) begin
                fail($sformatf(
                     "data byte %0d is %h expected %h", b, wire_byte, expected.data[8*b+:8]));
                break;
              end
            end else if (wire_byte != 0) begin
              fail($sformatf("pad byte %0d not zero", b));
              break;
            end
          end
        end
      end
      CELL_CONTROL: begin
        control_cell expected;
        parsed_control++;
        if (expect_tx_control.size() == 0 && pack_open) pack_close();
        while (flush_mode && expect_tx_control.size() > 1
               && (expect_tx_control[0].peer != int'(header.dst_adapter)
                   || expect_tx_control[0].messages[0] != parse_beats[1])) begin
          void'(expect_tx_control.pop_front());
        end
        if (expect_tx_control.size() == 0) begin
          fail("unexpected control cell on transmit");
        end else begin
          expected = expect_tx_control.pop_front();
          if (header.reserved != (cfg.restart_enable ? {cfg.restart_number, expected.epoch} : 16'h0000))
            fail($sformatf("control cell epoch %h, packed under %h", header.reserved, expected.epoch));
          if (int'(header.dst_adapter) != expected.peer || header.src_adapter != cfg.adapter_id) begin
            fail($sformatf(
                 "control cell adapters %0d to %0d", header.src_adapter, header.dst_adapter));
          end
          if (payload != expected.messages.size() || int'(header.length) != 16 * payload) begin
            fail($sformatf(
                 "control cell of %0d messages, expected %0d", payload, expected.messages.size()));
          end else begin
            for (int i = 0; i < payload; i++) begin
              if (parse_beats[1+i] != expected.messages[i]) fail("control message mismatch");
            end
          end
        end
      end
      CELL_MC_CONTROL: begin
        cell_header_t expected_header;
        message_t     expected_message;
        int           match;
        expected_header             = '0;
        expected_header.cell_type   = CELL_MC_CONTROL;
        expected_header.xoff        = header.xoff;
        expected_header.src_adapter = cfg.adapter_id;
        expected_header.mc_group    = '1;
        expected_header.length      = 16;
        expected_header.reserved    = expected_epoch(header);
        expected_header.hec         = header.hec;
        if (header != expected_header) fail($sformatf("pause header %h", header));

        // The cell carries the latest request, replacing any older one still waiting
        match = -1;
        foreach (pause_sets[i]) begin
          expected_message          = '0;
          expected_message.msg_type = MSG_MC_PAUSE;
          expected_message.total0   = TOTAL_W'(pause_sets[i]);
          if (payload == 1 && parse_beats[1] == expected_message) match = i;
        end
        if (match < 0) begin
          fail($sformatf("pause cell %h matches no request", parse_beats[1]));
        end else begin
          if (header_cycle - pause_cycles[0] > pause_tx_worst) pause_tx_worst = header_cycle - pause_cycles[0];
          for (int i = 0; i <= match; i++) begin
            void'(pause_cycles.pop_front());
            void'(pause_sets.pop_front());
          end
        end
        pause_cells++;
      end
      CELL_IDLE: begin
        longint gap;
        if (header.length != 0 || header.src_adapter != cfg.adapter_id) fail("idle header fields");
        gap = header_cycle - last_header_cycle;
        if (idle_cells != 0 && gap < idle_gap_min) idle_gap_min = gap;
        if (idle_cells != 0 && gap > idle_gap_max) idle_gap_max = gap;
        idle_cells++;
      end
      default: fail($sformatf("transmit cell of type %0d", header.cell_type));
    endcase

    // Loop the cell back through the channel
    if (loopback) begin
      fault_e fault;
      frame = new();
      foreach (parse_beats[i]) frame.beats.push_back(parse_beats[i]);
      fault = ($urandom_range(99, 0) < fault_percent) ? fault_kind : FAULT_NONE;
      send_to_channel(frame, fault);
    end
  endfunction

  // Check a header as it is first offered on the transmit pins against the plane's xoff
  function automatic void check_tx_start(logic [LINK_W-1:0] beat);
    cell_header_t header;
    header = cell_header_t'(beat);
    if (!xoff_window) return;
    if (header.cell_type == CELL_CONTROL) control_in_xoff++;
    if ((header.cell_type == CELL_UNICAST || header.cell_type == CELL_MULTICAST)
        && cycle > xoff_header_cycle + 8) begin
      late_data_starts++;
      fail($sformatf("data cell started %0d cycles after the xoff header",
                     cycle - xoff_header_cycle));
    end
  endfunction

  // Track the plane's xoff from each header beat sent to the receive pins
  function automatic void note_rx_header(logic [LINK_W-1:0] beat);
    cell_header_t header;
    header = cell_header_t'(beat);
    if (ref_hec(beat) != 32'(header.hec)) return;
    if (header.xoff && !xoff_window) xoff_header_cycle = cycle;
    xoff_window = header.xoff;
  endfunction

  // Take one beat from the transmit pins
  function automatic void parse_tx_beat(logic [LINK_W-1:0] beat);
    cell_header_t header;
    parse_beats.push_back(beat);
    if (parse_beats.size() == 1) begin
      header = cell_header_t'(beat);
      if (ref_hec(beat) != 32'(header.hec))
        fail($sformatf("transmit HEC %h, reference %h", header.hec, ref_hec(beat)));
      if (header.length > CELL_LEN_W'(SLOT_BYTES)) fail("transmit length above a cell");
      parse_need   = 2 + (int'(header.length) + 15) / 16;
      header_cycle = cycle;
    end
    if (parse_beats.size() == parse_need) begin
      check_tx_cell();
      last_header_cycle = header_cycle;
      parse_beats.delete();
    end
  endfunction

  // Compare a cell delivered to egress admission
  function automatic void check_rx_cell();
    data_cell expected;
    forever begin
      if (expect_rx_data.size() == 0) begin
        fail("unexpected received data cell");
        return;
      end
      expected = expect_rx_data.pop_front();
      if (expected.header == rx_if.header) break;
      if (!expected.maybe_lost) begin
        fail($sformatf("received header %h expected %h", rx_if.header, expected.header));
        lost_data++;
        return;
      end
      lost_data++;
    end
    for (int b = 0; b < int'(expected.header.length); b++) begin
      if (rx_if.data[8*b+:8] != expected.data[8*b+:8]) begin
        fail($sformatf(
             "received byte %0d is %h expected %h", b, rx_if.data[8*b+:8], expected.data[8*b+:8]));
        break;
      end
    end
    delivered_data++;
  endfunction

  // Compare a reported multicast pause
  function automatic void check_pause();
    while (expect_pause.size() != 0 && expect_pause[0] != pause_received && expect_pause_lost[0]) begin
      void'(expect_pause.pop_front());
      void'(expect_pause_lost.pop_front());
      if (pause_headers.size() != 0) begin
        void'(pause_headers.pop_front());
        void'(pause_short.pop_front());
      end
    end
    if (expect_pause.size() == 0 || expect_pause[0] != pause_received) begin
      fail($sformatf("pause %b reported, expected %b", pause_received,
                     (expect_pause.size() != 0) ? expect_pause[0] : '0));
      return;
    end
    void'(expect_pause.pop_front());
    void'(expect_pause_lost.pop_front());
    if (pause_headers.size() != 0) begin
      longint delay;
      delay = cycle - pause_headers.pop_front();
      if (pause_short.pop_front() && delay > pause_rx_worst) pause_rx_worst = delay;
    end
    pause_delivered++;
  endfunction

  // Compare a delivered control message
  function automatic void check_message();
    message_item expected;
    forever begin
      if (expect_messages.size() == 0) begin
        fail("unexpected received message");
        return;
      end
      expected = expect_messages.pop_front();
      if (expected.item == msg_if.message) break;
      if (!expected.maybe_lost) begin
        fail($sformatf("received message %h expected %h", msg_if.message, expected.item));
        return;
      end
      lost_messages++;
    end
    delivered_messages++;
  endfunction

  // Build a random data cell for the sprayer
  function automatic void new_spray_cell();
    cell_header_t header;
    logic [SLOT_W-1:0] data;
    int r;
    header = cell_header_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    r = $urandom_range(99, 0);
    header.cell_type = (r < 10) ? CELL_MULTICAST : CELL_UNICAST;
    header.dst_adapter = ($urandom_range(99, 0) < spray_misroute_percent) ? cfg.adapter_id + 7'd1 :
        cfg.adapter_id;
    header.length = CELL_LEN_W'($urandom_range(spray_max_length, spray_min_length));
    if (spray_source >= 0) header.src_adapter = ADAPTER_W'(spray_source);
    for (int w = 0; w < SLOT_W / 32; w++) data[32*w+:32] = $urandom();
    tx_if.header = header;
    tx_if.data = data;
    tx_if.cell_valid = 1'b1;
    spray_pending = 1'b1;
  endfunction

  // Build a random control message
  function automatic void new_message();
    peer_message_t item;
    item.message = message_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    item.peer = ADAPTER_W'(message_peers[$urandom_range(message_peers.size()-1, 0)]);
    tx_if.message = item;
    tx_if.msg_valid = 1'b1;
    message_pending = 1'b1;
  endfunction

  // Drive inputs at the falling edge and sample handshakes sent_before the rising edge
  always begin
    @(negedge clk);
    if (!spray_pending) tx_if.cell_valid = 1'b0;
    if (!message_pending) tx_if.msg_valid = 1'b0;
    if (rst_n && cfg.run) begin
      if (!spray_pending && spray_budget > 0 && $urandom_range(99, 0) < spray_percent)
        new_spray_cell();
      if (!message_pending && message_budget > 0 && $urandom_range(99, 0) < message_percent)
        new_message();
    end
    pcs_tx_ready = ($urandom_range(99, 0) < pcs_ready_percent);
    pause_send = 1'b0;
    if (rst_n && cfg.run && $urandom_range(999, 0) < pause_percent) begin
      pause_send = 1'b1;
      pause_id = (pause_id == '1) ? NUM_CLASSES'(1) : pause_id + 1'b1;
      pause_classes = pause_id;
      if (health_if.up && !health_if.flush) begin
        pause_cycles.push_back(cycle);
        pause_sets.push_back(pause_classes);
      end
    end
    rx_if.cell_ready = ($urandom_range(99, 0) < rx_ready_percent);
    msg_if.ready = ($urandom_range(99, 0) < msg_ready_percent);
    pcs_rx_valid = 1'b0;
    pcs_rx_data = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (channel.size() != 0 && channel[0].ready_cycle <= cycle && $urandom_range(
            99, 0
        ) >= rx_gap_percent) begin
      pcs_rx_valid = 1'b1;
      pcs_rx_data  = channel[0].beats[channel_index];
    end
    #0.5;
    if (rst_n) begin
      if (tx_if.cell_valid && tx_if.cell_ready) begin
        data_cell item;
        item = new();
        item.header = tx_if.header;
        item.data = tx_if.data;
        item.epoch = cfg.restart_enable ? {cfg.restart_number,
                                           (tx_if.header.cell_type == CELL_UNICAST) ? held_number(tx_if.header.dst_adapter)
                                                                                    : 8'h00} : 16'h0000;
        expect_tx_data.push_back(item);
        if (trace) $display("[trace] %0d accept %h", cycle, tx_if.header);
        accepted_data++;
        spray_budget--;
        spray_pending = 1'b0;
      end
      if (tx_if.msg_valid && tx_if.msg_ready) begin
        pack_accept(tx_if.message);
        message_budget--;
        message_pending = 1'b0;
      end
      if (health_if.peer_xoff) beats_since_xoff += int'(pcs_tx_valid && pcs_tx_ready);
      else beats_since_xoff = 0;
      if (pcs_tx_valid && !tx_beat_held && parse_beats.size() == 0) check_tx_start(pcs_tx_data);
      tx_beat_held = pcs_tx_valid && !pcs_tx_ready;
      if (pcs_tx_valid && pcs_tx_ready) parse_tx_beat(pcs_tx_data);
      if (trace && pcs_tx_valid && pcs_tx_ready)
        $display(
            "[trace] %0d tx v%0d r%0d %h rx v%0d %h cell_v%0d cell_r%0d",
            cycle,
            pcs_tx_valid,
            pcs_tx_ready,
            pcs_tx_data,
            pcs_rx_valid,
            pcs_rx_data,
            tx_if.cell_valid,
            tx_if.cell_ready
        );
      if (rx_if.cell_valid && rx_if.cell_ready) check_rx_cell();
      if (msg_if.valid && msg_if.ready) check_message();
      if (pause_received != '0) check_pause();
      if (health_if.reach_valid) begin
        reach_seen++;
        if (expect_reach.size() == 0) begin
          fail("unexpected reachability report");
        end else begin
          reach_item item;
          item = expect_reach.pop_front();
          if (int'(health_if.reach_plane) != item.plane || health_if.reach_adapters != item.adapters) begin
            fail("reachability report mismatch");
          end
        end
      end
      if (health_if.local_xoff) saw_local_xoff = 1'b1;
      count_cell_out += int'(events.cell_out);
      count_cell_in += int'(events.cell_in);
      count_hec += int'(events.hec_error);
      count_crc += int'(events.crc_error);
      count_misrouted += int'(events.cell_misrouted);
      count_msg_dropped += int'(events.message_dropped);
      count_flushed += int'(events.cell_flushed);
      count_epoch_cells += int'(events.epoch_cell);
      count_epoch_messages += int'(events.epoch_message);
    end
    if (pcs_rx_valid) begin
      if (channel_index == 0) note_rx_header(pcs_rx_data);
      if (channel_index == 0 && channel[0].carries_pause) begin
        pause_headers.push_back(cycle);
        pause_short.push_back(channel[0].beats.size() == 3);
      end
      channel_index++;
      if (channel_index == channel[0].beats.size()) begin
        void'(channel.pop_front());
        channel_index = 0;
      end
    end
  end

  // Put every knob and scoreboard back to its quiet state
  task automatic clear_test();
    spray_budget = 0;
    spray_percent = 100;
    spray_min_length = 1;
    spray_max_length = 256;
    spray_misroute_percent = 0;
    spray_source = -1;
    message_budget = 0;
    message_percent = 100;
    message_peers = '{0};
    pcs_ready_percent = 100;
    rx_ready_percent = 100;
    msg_ready_percent = 100;
    rx_gap_percent = 0;
    channel_delay = 4;
    loopback = 1'b1;
    fault_percent = 0;
    fault_kind = FAULT_NONE;
    flush_mode = 1'b0;
    pause_percent = 0;
    pause_cycles.delete();
    pause_sets.delete();
    pause_headers.delete();
    pause_short.delete();
    expect_pause.delete();
    expect_pause_lost.delete();
    pause_id = '0;
    pause_cells = 0;
    pause_extracted = 0;
    pause_delivered = 0;
    pause_tx_worst = 0;
    pause_rx_worst = 0;
    messages_maybe_lost = 1'b0;
    test_errors = 0;
    count_cell_out = 0;
    count_cell_in = 0;
    count_hec = 0;
    count_crc = 0;
    count_misrouted = 0;
    count_msg_dropped = 0;
    count_flushed = 0;
    count_epoch_cells = 0;
    count_epoch_messages = 0;
    expect_epoch_cells = 0;
    expect_epoch_messages = 0;
    parsed_cells = 0;
    parsed_data = 0;
    parsed_control = 0;
    delivered_data = 0;
    delivered_messages = 0;
    lost_data = 0;
    lost_messages = 0;
    expect_cell_in_min = 0;
    expect_cell_in_max = 0;
    expect_misrouted_min = 0;
    expect_misrouted_max = 0;
    expect_hec_min = 0;
    expect_hec_max = 0;
    expect_crc_min = 0;
    expect_crc_max = 0;
    closed_control = 0;
    accepted_data = 0;
    saw_local_xoff = 1'b0;
    reach_seen = 0;
    idle_gap_min = 1 << 30;
    idle_gap_max = 0;
    idle_cells = 0;
    max_xoff_beats = 26;
    xoff_window = 1'b0;
    xoff_header_cycle = 0;
    tx_beat_held = 1'b0;
    late_data_starts = 0;
    control_in_xoff = 0;
    taint_next = 1'b0;
    hunting = 1'b0;
    health_if.flush = 1'b0;
    health_if.up = 1'b1;
    pause_send = 1'b0;
    pause_classes = '0;
    pcs_block_lock = 1'b1;
    cfg.lnk_pack_wait = 6'd8;
    cfg.lnk_idle_interval = 12'd2000;
  endtask

  // Wait until both directions are quiet
  task automatic drain(int limit);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit && quiet < 200; i++) begin
      @(negedge clk);
      if (spray_pending || message_pending || channel.size() != 0 || rx_if.cell_valid || msg_if.valid
          || pcs_tx_valid || spray_budget > 0 || message_budget > 0 || !health_if.tx_empty) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    if (quiet < 200) fail("traffic did not drain");
  endtask

  // Check scoreboards and counters after a test
  task automatic finish_test(string name, bit exact_counts);
    int remaining_data;
    int remaining_messages;
    remaining_data = 0;
    remaining_messages = 0;
    foreach (expect_rx_data[i]) begin
      if (!expect_rx_data[i].maybe_lost) remaining_data++;
    end
    foreach (expect_messages[i]) begin
      if (!expect_messages[i].maybe_lost) remaining_messages++;
    end
    if (remaining_data != 0) fail($sformatf("%0d data cells never delivered", remaining_data));
    foreach (expect_pause_lost[i]) begin
      if (!expect_pause_lost[i]) fail("multicast pause never reported");
    end
    expect_pause.delete();
    expect_pause_lost.delete();
    if (remaining_messages != 0)
      fail($sformatf("%0d messages never delivered", remaining_messages));
    if (expect_tx_data.size() != 0 && !flush_mode)
      fail($sformatf("%0d sprayed cells never sent", expect_tx_data.size()));
    if (expect_reach.size() != 0) fail("reachability cells not reported");
    if (count_cell_out != parsed_cells)
      fail($sformatf("cell_out %0d, cells on the wire %0d", count_cell_out, parsed_cells));
    if (exact_counts) begin
      if (count_cell_in < expect_cell_in_min || count_cell_in > expect_cell_in_max) begin
        fail($sformatf(
             "cell_in %0d outside %0d..%0d", count_cell_in, expect_cell_in_min, expect_cell_in_max
             ));
      end
      if (count_misrouted < expect_misrouted_min || count_misrouted > expect_misrouted_max) begin
        fail($sformatf(
             "misrouted %0d outside %0d..%0d",
             count_misrouted,
             expect_misrouted_min,
             expect_misrouted_max
             ));
      end
      if (count_hec < expect_hec_min || count_hec > expect_hec_max) begin
        fail($sformatf("hec errors %0d outside %0d..%0d", count_hec, expect_hec_min, expect_hec_max
             ));
      end
      if (count_epoch_cells != expect_epoch_cells || count_epoch_messages != expect_epoch_messages) begin
        fail($sformatf("epoch drops %0d cells and %0d messages, expected %0d and %0d", count_epoch_cells,
                       count_epoch_messages, expect_epoch_cells, expect_epoch_messages));
      end
      if (count_crc < expect_crc_min || count_crc > expect_crc_max) begin
        fail($sformatf("crc errors %0d outside %0d..%0d", count_crc, expect_crc_min, expect_crc_max
             ));
      end
    end
    expect_rx_data.delete();
    expect_messages.delete();
    expect_tx_data.delete();
    expect_tx_control.delete();
    pack_open = 1'b0;
    if (test_errors == 0) begin
      tests_passed++;
      $display(
          "[tb_lnk] cycle %0d PASS %s (sent %0d cells, %0d data delivered, %0d messages delivered)",
          cycle, name, parsed_cells, delivered_data, delivered_messages);
    end else begin
      tests_failed++;
      $display("[tb_lnk] cycle %0d FAIL %s (%0d errors)", cycle, name, test_errors);
    end
  endtask

  // Reset the link and start from an empty channel
  task automatic reset_link(int adapter);
    rst_n = 1'b0;
    cfg = '0;
    cfg.adapter_id = ADAPTER_W'(adapter);
    cfg.lnk_xoff_level = 8'(XOFF_LEVEL);
    cfg.lnk_xon_level = 8'(XON_LEVEL);
    peer_number = '0;
    peer_recorded = '0;
    tx_if.cell_valid = 1'b0;
    tx_if.msg_valid = 1'b0;
    spray_pending = 1'b0;
    message_pending = 1'b0;
    channel.delete();
    channel_index = 0;
    parse_beats.delete();
    expect_rx_data.delete();
    expect_messages.delete();
    expect_tx_data.delete();
    expect_tx_control.delete();
    expect_reach.delete();
    pack_open = 1'b0;
    clear_test();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    cfg.run = 1'b1;
    last_header_cycle = cycle;
  endtask

  // Inject a cell built by the testbench
  task automatic inject(cell_header_t header, logic [LINK_W-1:0] payload[$], fault_e fault);
    wire_cell frame;
    frame = new();
    frame.beats.push_back(header);
    foreach (payload[i]) frame.beats.push_back(payload[i]);
    seal(frame);
    send_to_channel(frame, fault);
  endtask

  // Known answer from the cell format example
  task automatic test_known_answer();
    logic [LINK_W-1:0] header_beat;
    cell_header_t header;
    logic [LINK_W-1:0] payload;
    int unsigned crc;
    reset_link(9);
    header_beat = 128'h10312255400048d048d0064000009dc1;
    if (ref_hec(header_beat) != 32'h9dc1) fail($sformatf("reference HEC %h", ref_hec(header_beat)));
    if (header_hec(header_beat) != 16'h9dc1) fail("package HEC differs from the example");
    crc = ref_crc32(0, header_beat);
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < 16; i++) payload[8*i+:8] = 8'(16 * b + i);
      crc = ref_crc32(crc, payload);
    end
    if (crc != 32'h35a28054) fail($sformatf("reference CRC %h", crc));

    // Send the example through the link and compare the wire
    header = cell_header_t'(header_beat);
    header.hec = 16'h5555;
    @(negedge clk);
    tx_if.header = header;
    for (int i = 0; i < 64; i++) tx_if.data[8*i+:8] = 8'(i);
    tx_if.data[SLOT_W-1:512] = '1;
    tx_if.cell_valid = 1'b1;
    spray_pending = 1'b1;
    spray_budget = 1;
    wait (pcs_tx_valid && pcs_tx_ready && pcs_tx_data[127:124] == 4'(CELL_UNICAST));
    if (pcs_tx_data != header_beat) fail($sformatf("example header on the wire %h", pcs_tx_data));
    drain(2000);
    finish_test("known_answer", 1);
  endtask

  // Random data cells through the loopback
  task automatic test_loopback(string name, int cells, int ready_percent, int rx_percent,
                               int gap_percent, int messages, int misroute_percent);
    reset_link(5);
    spray_misroute_percent = misroute_percent;
    pcs_ready_percent = ready_percent;
    rx_ready_percent = rx_percent;
    rx_gap_percent = gap_percent;
    message_peers = '{5, 5, 5, 9, 17};
    message_budget = messages;
    message_percent = 30;
    spray_budget = cells;
    drain(200000);
    finish_test(name, 1);
  endtask

  // Multicast pause cells beside full data cells and control traffic
  task automatic test_pause(int ready_percent);
    reset_link(6);
    pcs_ready_percent = ready_percent;
    spray_min_length = 241;
    spray_max_length = 256;
    spray_budget = 1500;
    message_peers = '{6, 6, 2};
    message_budget = 400;
    message_percent = 20;
    pause_percent = 15;
    drain(200000);
    pause_percent = 0;
    if (pause_cells < 10) fail($sformatf("only %0d pause cells", pause_cells));
    if (pause_sets.size() != 0) fail($sformatf("%0d pause requests never sent", pause_sets.size()));
    if (pause_delivered < pause_cells || expect_pause.size() != 0)
      fail($sformatf("%0d pause cells, %0d reported, %0d waiting", pause_cells, pause_delivered, expect_pause.size()));
    if (ready_percent == 100 && pause_tx_worst > 22)
      fail($sformatf("pause header %0d cycles after the request", pause_tx_worst));
    if (ready_percent == 100 && pause_rx_worst > 5)
      fail($sformatf("pause reported %0d cycles after its header arrived", pause_rx_worst));
    $display("[tb_lnk] pause: %0d cells, request to header at most %0d cycles, header in to report at most %0d cycles",
             pause_cells, pause_tx_worst, pause_rx_worst);
    finish_test($sformatf("multicast_pause_ready_%0d", ready_percent), 1);
  endtask

  // Control packing against the reference packer
  task automatic test_packing(int wait_cycles);
    reset_link(3);
    cfg.lnk_pack_wait = 6'(wait_cycles);
    message_peers = '{3, 3, 3, 3, 3, 4, 3, 3, 3, 3, 3, 3};
    message_budget = 600;
    message_percent = 60;
    drain(100000);
    if (parsed_control < 20) fail("too few control cells");
    finish_test($sformatf("control_packing_wait_%0d", wait_cycles), 1);
  endtask

  // Full rate with back-to-back maximum cells
  task automatic test_throughput(int min_length, int max_length, int cells);
    int beats;
    int received;
    reset_link(7);
    spray_min_length = min_length;
    spray_max_length = max_length;
    spray_budget = cells;
    repeat (200) @(negedge clk);
    beats = 0;
    received = 0;
    for (int i = 0; i < 2000; i++) begin
      @(negedge clk);
      #0.6;
      beats += int'(pcs_tx_valid && pcs_tx_ready);
      received += int'(pcs_rx_valid);
    end
    if (beats != 2000) fail($sformatf("transmit carried %0d beats in 2000 cycles", beats));
    if (received != 2000) fail($sformatf("receive took %0d beats in 2000 cycles", received));
    drain(100000);
    if (delivered_data != cells) fail("not every cell delivered");
    $display("[tb_lnk] %0d to %0d bytes: %0d transmit and %0d receive beats in 2000 cycles",
             min_length, max_length, beats, received);
    finish_test($sformatf("full_rate_%0d_to_%0d_bytes", min_length, max_length), 1);
  endtask

  // Idle refresh at the configured interval
  task automatic test_idle(int interval);
    longint expected_gap;
    reset_link(2);
    cfg.lnk_idle_interval = 12'(interval);
    repeat ((interval + 4) * 12) @(negedge clk);
    if (idle_cells < 10) fail($sformatf("%0d idle cells", idle_cells));
    expected_gap = (interval == 0) ? 2 : interval + 1;
    if (idle_gap_min != expected_gap || idle_gap_max != expected_gap) begin
      fail($sformatf("idle gap %0d..%0d, expected %0d", idle_gap_min, idle_gap_max, expected_gap));
    end
    cfg.lnk_idle_interval = 12'd2000;
    drain(10000);
    finish_test($sformatf("idle_refresh_%0d", interval), 1);
  endtask

  // Faults on the channel
  task automatic test_fault(string name, fault_e kind, bit exact_counts);
    reset_link(6);
    fault_kind = kind;
    fault_percent = 12;
    message_peers = '{6, 6, 11};
    message_budget = 200;
    message_percent = 20;
    spray_budget = 400;
    drain(200000);
    if (count_hec + count_crc == 0) fail("no error detected");
    finish_test(name, exact_counts);
  endtask

  // Cells that the link must drop or report
  task automatic test_injected();
    cell_header_t header;
    logic [LINK_W-1:0] payload[$];
    reset_link(12);
    loopback = 1'b0;
    repeat (20) @(negedge clk);
    for (int round = 0; round < 40; round++) begin
      // Reachability
      header = '0;
      header.cell_type = CELL_REACH;
      header.src_adapter = ADAPTER_W'(round % 8);
      header.length = 16;
      payload = '{{$urandom(), $urandom(), $urandom(), $urandom()}};
      inject(header, payload, FAULT_NONE);

      // Unicast for another adapter
      header = cell_header_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      header.cell_type = CELL_UNICAST;
      header.reserved = '0;
      header.dst_adapter = 7'd13;
      header.length = 40;
      payload = '{128'h1, 128'h2, 128'h3};
      inject(header, payload, FAULT_NONE);

      // Multicast for another adapter is taken
      header.cell_type = CELL_MULTICAST;
      header.length = 33;
      inject(header, payload, FAULT_NONE);

      // Unknown type
      header.cell_type = cell_type_e'(4'd9);
      inject(header, payload, FAULT_NONE);

      // Control cell from another adapter
      header = '0;
      header.cell_type = CELL_CONTROL;
      header.src_adapter = ADAPTER_W'(round + 20);
      header.dst_adapter = 7'd12;
      header.length = 32;
      payload = '{
          {$urandom(), $urandom(), $urandom(), $urandom()},
          {$urandom(), $urandom(), $urandom(), $urandom()}
      };
      inject(header, payload, FAULT_NONE);

      // Control cell for another adapter
      header.dst_adapter = 7'd14;
      inject(header, payload, FAULT_NONE);

      // Idle with a length, and a header with a length past a cell
      header = '0;
      header.cell_type = CELL_IDLE;
      header.length = 16;
      payload = '{128'h0};
      inject(header, payload, FAULT_NONE);
      header.length = 300;
      payload.delete();
      inject(header, payload, FAULT_NONE);
      header.length = 0;
      inject(header, payload, FAULT_NONE);
      repeat (30) @(negedge clk);
    end
    drain(20000);
    if (reach_seen != 40) fail($sformatf("%0d reachability reports", reach_seen));
    finish_test("injected_cells", 1);
  endtask

  // Cells and messages of another epoch are dropped, restart messages kept, and sent cells stamped
  task automatic test_epoch();
    cell_header_t header;
    logic [LINK_W-1:0] payload[$];
    message_t message;
    localparam logic [RESTART_W-1:0] OWN = 8'h5a;
    reset_link(12);
    loopback = 1'b0;
    cfg.restart_enable = 1'b1;
    cfg.restart_number = OWN;
    peer_recorded[9] = 1'b1;
    peer_number[9] = 8'd40;
    repeat (20) @(negedge clk);
    for (int round = 0; round < 20; round++) begin
      // Unicast data in the right epoch, then with each number wrong
      header = '0;
      header.cell_type = CELL_UNICAST;
      header.src_adapter = 7'd9;
      header.dst_adapter = 7'd12;
      header.seq = SEQ_W'(round);
      header.first = 1'b1;
      header.last = 1'b1;
      header.length = 20;
      header.reserved = {8'd40, OWN};
      payload = '{{$urandom(), $urandom(), $urandom(), $urandom()}, {$urandom(), $urandom(), $urandom(), $urandom()}};
      inject(header, payload, FAULT_NONE);
      header.reserved = {8'd41, OWN};
      inject(header, payload, FAULT_NONE);
      header.reserved = {8'd40, OWN + 8'd1};
      inject(header, payload, FAULT_NONE);

      // Multicast checks the sender number only
      header.cell_type = CELL_MULTICAST;
      header.reserved = {8'd40, 8'd99};
      inject(header, payload, FAULT_NONE);
      header.reserved = {8'd39, 8'd0};
      inject(header, payload, FAULT_NONE);

      // A sender without a record
      header.cell_type = CELL_UNICAST;
      header.src_adapter = 7'd10;
      header.reserved = '0;
      inject(header, payload, FAULT_NONE);

      // Control cell of another epoch keeps only its restart message
      header = '0;
      header.cell_type = CELL_CONTROL;
      header.src_adapter = 7'd9;
      header.dst_adapter = 7'd12;
      header.length = 48;
      header.reserved = {8'd41, OWN};
      payload.delete();
      message = message_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      message.msg_type = MSG_GRANT;
      payload.push_back(message);
      message.msg_type = MSG_RESTART;
      payload.push_back(message);
      message = '0;
      message.msg_type = MSG_MC_PAUSE;
      message.total0 = TOTAL_W'(round % 255 + 1);
      payload.push_back(message);
      inject(header, payload, FAULT_NONE);

      // The same cell in the right epoch delivers everything
      header.reserved = {8'd40, OWN};
      inject(header, payload, FAULT_NONE);
      repeat (60) @(negedge clk);
    end
    drain(20000);
    finish_test("epoch_injected", 1);

    // Records that change under traffic: every cell keeps the number it took on entry
    reset_link(12);
    loopback = 1'b0;
    cfg.restart_enable = 1'b1;
    cfg.restart_number = OWN;
    message_peers = '{7, 12, 12};
    spray_source = 12;
    spray_budget = 400;
    message_budget = 300;
    message_percent = 40;
    pcs_ready_percent = 50;
    for (int step = 0; step < 200 && (spray_budget > 0 || message_budget > 0); step++) begin
      repeat ($urandom_range(40, 3)) @(negedge clk);
      peer_recorded[12] = $urandom_range(3, 0) != 0;
      peer_number[12] = 8'($urandom_range(255, 0));
      peer_recorded[7] = $urandom_range(3, 0) != 0;
      peer_number[7] = 8'($urandom_range(255, 0));
    end
    drain(100000);
    finish_test("epoch_taken_on_entry", 0);

    // Loop back with the own record, then with a wrong one so that every data cell is dropped
    for (int pass = 0; pass < 2; pass++) begin
      reset_link(12);
      cfg.restart_enable = 1'b1;
      cfg.restart_number = OWN;
      peer_recorded[12] = 1'b1;
      peer_number[12] = (pass == 0) ? OWN : OWN + 8'd3;
      peer_recorded[7] = 1'b1;
      peer_number[7] = 8'd200;
      message_peers = '{7, 12};
      spray_source = 12;
      spray_budget = 300;
      message_budget = 200;
      message_percent = 30;
      drain(100000);
      finish_test((pass == 0) ? "epoch_loopback" : "epoch_loopback_wrong_record", 1);
    end
  endtask

  // The epoch check of a cell is decided at its header, so an enable that changes after the cycle
  // in which the header is checked leaves the whole cell as decided
  task automatic test_epoch_at_header();
    cell_header_t header;
    logic [LINK_W-1:0] payload[$];
    logic [LINK_W-1:0] header_beat;
    message_t message;
    localparam logic [RESTART_W-1:0] OWN = 8'h5a;
    for (int pass = 0; pass < 4; pass++) begin
      bit start_enabled;
      bit in_time;
      start_enabled = pass >= 2;
      in_time = pass[0];
      reset_link(12);
      loopback = 1'b0;
      cfg.restart_number = OWN;
      peer_recorded[9] = 1'b1;
      peer_number[9] = 8'd40;
      repeat (20) @(negedge clk);

      // Control cell of eight grants in the wrong epoch
      header = '0;
      header.cell_type = CELL_CONTROL;
      header.src_adapter = 7'd9;
      header.dst_adapter = 7'd12;
      header.length = 128;
      header.reserved = {8'd41, OWN};
      payload.delete();
      for (int index = 0; index < MAX_CTL_MESSAGES; index++) begin
        message = message_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        message.msg_type = MSG_GRANT;
        payload.push_back(message);
      end
      header.hec = 16'(ref_hec(header));
      header_beat = header;

      // Expect the outcome under the enable that the check will see
      cfg.restart_enable = in_time ? !start_enabled : start_enabled;
      inject(header, payload, FAULT_NONE);
      cfg.restart_enable = start_enabled;

      // Flip the enable in the cycle of the check, or one cycle after it
      do begin
        @(negedge clk);
        #0.1;
      end while (!(pcs_rx_valid && pcs_rx_data == header_beat));
      @(negedge clk);
      if (!in_time) @(negedge clk);
      cfg.restart_enable = !start_enabled;
      drain(2000);
      finish_test({"epoch_at_header_", start_enabled ? "disable" : "enable", in_time ? "_in_time" : "_late"}, 1);
    end
  endtask

  // Data stops while the plane says xoff
  task automatic test_peer_xoff();
    cell_header_t header;
    logic [LINK_W-1:0] payload[$];
    int sent_before;
    reset_link(8);
    loopback = 1'b0;
    spray_min_length = 200;
    spray_budget = 300;
    repeat (100) @(negedge clk);
    header = '0;
    header.cell_type = CELL_IDLE;
    header.xoff = 1'b1;
    payload.delete();
    inject(header, payload, FAULT_NONE);
    wait (health_if.peer_xoff);
    repeat (60) @(negedge clk);
    sent_before = parsed_data;
    repeat (2000) @(negedge clk);
    if (parsed_data != sent_before) fail("data cells sent during peer xoff");
    if (parsed_data == 0) fail("no data sent_before xoff");
    header.xoff = 1'b0;
    inject(header, payload, FAULT_NONE);
    drain(100000);
    if (parsed_data != 300) fail($sformatf("%0d data cells sent after xoff cleared", parsed_data));
    finish_test("peer_xoff", 1);
  endtask

  // The plane's xoff arrives while the PCS holds ready low with data cells queued, and stays
  // after the stall ends. Cells queued before the xoff must wait, control cells keep going.
  task automatic test_xoff_stall();
    cell_header_t header;
    logic [LINK_W-1:0] payload[$];
    int stall_cycles;
    int hold_cycles;
    int waited;
    reset_link(8);
    loopback = 1'b0;
    spray_min_length = 1;
    spray_max_length = 64;
    spray_budget = 1000000;
    message_peers = '{4, 9};
    message_budget = 1000000;
    message_percent = 4;
    header = '0;
    header.cell_type = CELL_IDLE;
    payload.delete();
    for (int stall = 0; stall < 24; stall++) begin
      repeat ($urandom_range(40, 10)) @(negedge clk);
      stall_cycles = $urandom_range(150, 30);
      hold_cycles = $urandom_range(200, 20);

      // Stall the PCS, then send the xoff while it is still stalled
      pcs_ready_percent = 0;
      waited = $urandom_range(stall_cycles - 12, 2);
      repeat (waited) @(negedge clk);
      header.xoff = 1'b1;
      inject(header, payload, FAULT_NONE);
      while (!xoff_window) begin
        @(negedge clk);
        waited++;
      end
      if (waited < stall_cycles) repeat (stall_cycles - waited) @(negedge clk);

      // Release the PCS and hold xoff
      pcs_ready_percent = 100;
      repeat (hold_cycles) @(negedge clk);
      header.xoff = 1'b0;
      inject(header, payload, FAULT_NONE);
      while (xoff_window) @(negedge clk);
    end
    spray_budget = 0;
    message_budget = 0;
    drain(100000);
    if (control_in_xoff == 0) fail("no control cell sent under xoff");
    $display("[tb_lnk] xoff_stall: %0d data cells, %0d control cells started under xoff, %0d late data starts",
             parsed_data, control_in_xoff, late_data_starts);
    finish_test("xoff_stall", 1);
  endtask

  // Receive buffer xoff holds a plane with 64 beats in flight
  task automatic test_local_xoff(int min_length, int max_length);
    int release_wait;
    reset_link(4);
    channel_delay = 32;
    spray_min_length = min_length;
    spray_max_length = max_length;
    spray_budget = 600;
    rx_ready_percent = 0;
    repeat (4000) @(negedge clk);
    if (!saw_local_xoff) fail("receive buffer never raised xoff");
    if (delivered_data != 0) fail("cells delivered while admission stalled");
    if (!health_if.peer_xoff) fail("looped xoff did not reach the transmit side");

    // Release must travel at once in an idle cell, not wait for the refresh
    rx_ready_percent = 100;
    release_wait = 0;
    while (health_if.local_xoff && release_wait < 1000) begin
      @(negedge clk);
      release_wait++;
    end
    release_wait = 0;
    while (health_if.peer_xoff && release_wait < 1000) begin
      @(negedge clk);
      release_wait++;
    end
    if (release_wait > channel_delay + 12)
      fail($sformatf("xon took %0d cycles to loop back", release_wait));
    drain(200000);
    if (delivered_data != 600) fail($sformatf("%0d of 600 cells delivered", delivered_data));
    finish_test($sformatf("local_xoff_%0d_to_%0d_bytes", min_length, max_length), 1);
  endtask

  // Receive buffer xoff counts a data cell in progress as taken, so check it in the middle of
  // each payload while the buffer fills one cell at a time
  task automatic test_xoff_level();
    cell_header_t header;
    logic [LINK_W-1:0] payload[$];
    int cells;
    bit expected;
    reset_link(5);
    loopback = 1'b0;
    rx_ready_percent = 0;
    cells = RX_CELLS - XOFF_LEVEL + 2;
    for (int index = 0; index < cells; index++) begin
      header = '0;
      header.cell_type = CELL_UNICAST;
      header.dst_adapter = 7'd5;
      header.src_adapter = 7'd9;
      header.length = CELL_LEN_W'(SLOT_BYTES);
      payload.delete();
      for (int beat = 0; beat < SLOT_BYTES / (LINK_W / 8); beat++) begin
        payload.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      end
      inject(header, payload, FAULT_NONE);

      // Look at xoff with three quarters of the payload on the wire
      while (channel.size() == 0 || channel_index < 13) @(negedge clk);
      expected = (RX_CELLS - index - 1) <= XOFF_LEVEL;
      if (health_if.local_xoff != expected) begin
        fail($sformatf("xoff %0d in the payload of cell %0d, expected %0d", health_if.local_xoff,
                       index, expected));
      end
      while (channel.size() != 0) @(negedge clk);
      repeat (8) @(negedge clk);
      if (delivered_data != 0) fail("cell delivered while admission stalled");
    end
    rx_ready_percent = 100;
    drain(20000);
    if (delivered_data != cells) fail($sformatf("%0d of %0d cells delivered", delivered_data, cells));
    if (health_if.local_xoff) fail("xoff still raised with the receive buffer empty");
    finish_test("xoff_level", 1);
  endtask

  // Full message buffer drops and counts
  task automatic test_message_overflow();
    reset_link(10);
    message_peers = '{10};
    message_budget = 400;
    message_percent = 100;
    messages_maybe_lost = 1'b1;
    msg_ready_percent = 0;
    repeat (400) @(negedge clk);
    msg_ready_percent = 30;
    drain(100000);
    foreach (expect_messages[i]) lost_messages++;
    if (count_msg_dropped == 0) fail("no message dropped");
    if (lost_messages != count_msg_dropped) begin
      fail($sformatf("%0d messages missing, %0d counted", lost_messages, count_msg_dropped));
    end
    if (delivered_messages + lost_messages + pause_extracted != 400) fail("message accounting");
    finish_test("message_overflow", 1);
  endtask

  // Flush discards queued cells
  task automatic test_flush();
    reset_link(11);
    flush_mode = 1'b1;
    spray_budget = 60;
    message_peers = '{11, 2};
    message_budget = 40;
    message_percent = 50;
    pcs_ready_percent = 0;
    repeat (300) @(negedge clk);
    health_if.flush = 1'b1;
    repeat (10) @(negedge clk);
    pcs_ready_percent = 100;
    repeat (20) @(negedge clk);
    health_if.flush = 1'b0;
    drain(100000);
    if (pack_open) pack_close();
    if (count_flushed == 0) fail("nothing flushed");
    if (parsed_data + parsed_control + count_flushed != accepted_data + closed_control) begin
      fail($sformatf(
           "sent %0d data and %0d control, flushed %0d, queued %0d data and %0d control",
           parsed_data,
           parsed_control,
           count_flushed,
           accepted_data,
           closed_control
           ));
    end
    $display("[tb_lnk] flush: %0d data and %0d control cells sent, %0d flushed", parsed_data,
             parsed_control, count_flushed);

    // Traffic after the flush is checked in full
    foreach (expect_rx_data[i]) expect_rx_data[i].maybe_lost = 1'b1;
    foreach (expect_messages[i]) expect_messages[i].maybe_lost = 1'b1;
    expect_tx_data.delete();
    expect_tx_control.delete();
    flush_mode = 1'b0;
    spray_budget = 100;
    message_budget = 60;
    message_percent = 20;
    drain(100000);
    finish_test("flush", 0);
  endtask

  // Block lock loss in mid-traffic
  task automatic test_block_lock();
    reset_link(13);
    fault_percent = 0;
    rx_gap_percent = 20;
    spray_budget = 500;
    message_peers = '{13};
    message_budget = 100;
    message_percent = 10;
    for (int i = 0; i < 6; i++) begin
      repeat (300) @(negedge clk);
      pcs_block_lock = 1'b0;
      foreach (expect_rx_data[j]) expect_rx_data[j].maybe_lost = 1'b1;
      foreach (expect_messages[j]) expect_messages[j].maybe_lost = 1'b1;
      repeat (7) @(negedge clk);
      pcs_block_lock = 1'b1;
      foreach (expect_rx_data[j]) expect_rx_data[j].maybe_lost = 1'b1;
      foreach (expect_messages[j]) expect_messages[j].maybe_lost = 1'b1;
    end
    drain(100000);
    if (delivered_data < 300) fail($sformatf("only %0d cells delivered", delivered_data));
    finish_test("block_lock_loss", 0);
  endtask

  // Nothing moves sent_before run
  task automatic test_not_running();
    cell_header_t header;
    logic [LINK_W-1:0] payload[$];
    reset_link(14);
    cfg.run  = 1'b0;
    loopback = 1'b0;
    repeat (10) @(negedge clk);
    header = '0;
    header.cell_type = CELL_UNICAST;
    header.dst_adapter = 7'd14;
    header.length = 16;
    payload = '{128'h5};
    inject(header, payload, FAULT_NONE);
    expect_rx_data.delete();
    expect_cell_in_min = 0;
    expect_cell_in_max = 0;
    tx_if.header = header;
    tx_if.cell_valid = 1'b1;
    tx_if.message = '0;
    tx_if.msg_valid = 1'b1;
    repeat (200) @(negedge clk);
    if (tx_if.cell_ready || tx_if.msg_ready) fail("ready sent_before run");
    if (pcs_tx_valid) fail("transmit sent_before run");
    if (rx_if.cell_valid || count_cell_in != 0) fail("receive sent_before run");
    tx_if.cell_valid = 1'b0;
    tx_if.msg_valid  = 1'b0;
    finish_test("not_running", 1);
  endtask

  // Reset in mid-traffic, then clean traffic
  task automatic test_reset_mid_traffic();
    reset_link(15);
    spray_budget = 1000;
    message_peers = '{15};
    message_budget = 300;
    message_percent = 20;
    repeat (1500) @(negedge clk);
    reset_link(15);
    spray_budget = 200;
    message_peers = '{15, 1};
    message_budget = 100;
    message_percent = 20;
    drain(100000);
    finish_test("reset_mid_traffic", 1);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    tests_passed = 0;
    tests_failed = 0;
    pcs_rx_valid = 1'b0;
    pcs_rx_data = '0;
    trace = $test$plusargs("trace");
    $display("[tb_lnk] link layer unit test");
    test_known_answer();
    test_loopback("loopback_data", 300, 100, 100, 0, 0, 0);
    test_loopback("loopback_backpressure", 400, 55, 40, 25, 300, 10);
    test_packing(0);
    test_packing(4);
    test_packing(20);
    test_pause(100);
    test_pause(60);
    test_throughput(256, 256, 400);
    test_throughput(1, 16, 1200);
    test_idle(40);
    test_idle(0);
    test_fault("header_corruption", FAULT_HEADER_BIT, 1);
    test_fault("payload_corruption", FAULT_PAYLOAD_BIT, 1);
    test_fault("trailer_corruption", FAULT_TRAILER_BIT, 1);
    test_fault("beat_drop", FAULT_DROP_BEAT, 1);
    test_fault("bit_slip", FAULT_BIT_SLIP, 1);
    test_injected();
    test_epoch();
    test_epoch_at_header();
    test_peer_xoff();
    test_xoff_stall();
    test_local_xoff(1, 16);
    test_local_xoff(1, 256);
    test_xoff_level();
    test_message_overflow();
    test_flush();
    test_block_lock();
    test_not_running();
    test_reset_mid_traffic();
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule

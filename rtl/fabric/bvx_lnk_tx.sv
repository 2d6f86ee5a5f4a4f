// Link transmit framing

module bvx_lnk_tx
  import bvx_pkg::*;
#(
  parameter int unsigned TX_CELLS = 4,
  localparam int unsigned MESSAGE_COUNT_W = $clog2(MAX_CTL_MESSAGES + 1)
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  config_t                            cfg,
  input  logic                               flush,
  input  logic                               in_service,
  input  logic                               pause_send,
  input  logic         [    NUM_CLASSES-1:0] pause_classes,
  input  logic                               local_xoff,
  input  logic                               peer_xoff,
  input  logic                               cell_valid,
  output logic                               cell_ready,
  input  cell_header_t                       cell_header,
  input  logic         [         SLOT_W-1:0] cell_data,
  input  logic [NUM_ADAPTERS-1:0][RESTART_W-1:0] peer_number,
  input  logic         [   NUM_ADAPTERS-1:0] peer_recorded,
  input  logic                               control_valid,
  input  logic         [      RESTART_W-1:0] control_epoch,
  input  logic         [      ADAPTER_W-1:0] control_peer,
  input  logic         [MESSAGE_COUNT_W-1:0] control_count,
  output logic                               control_pop,
  output logic                               control_discard,
  output logic                               message_read,
  input  message_t                           message_data,
  input  logic                               control_empty,
  output logic         [         LINK_W-1:0] pcs_tx_data,
  output logic                               pcs_tx_valid,
  input  logic                               pcs_tx_ready,
  output logic                               tx_empty,
  output logic                               cell_out,
  output logic                               cell_flushed
);

  localparam int unsigned SLOT_ID_W = $clog2(TX_CELLS);
  localparam int unsigned BEAT_INDEX_W = $clog2(MAX_PAYLOAD_BEATS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_INDEX_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [1:0] {
    KIND_DATA    = 2'd0,
    KIND_CONTROL = 2'd1,
    KIND_IDLE    = 2'd2,
    KIND_PAUSE   = 2'd3
  } cell_kind_e;

  typedef enum logic [1:0] {
    BEAT_HEADER  = 2'd0,
    BEAT_PAYLOAD = 2'd1,
    BEAT_TRAILER = 2'd2
  } beat_kind_e;

  // Buffer pointers
  logic         [        SLOT_ID_W:0] write_pointer;
  logic         [        SLOT_ID_W:0] start_pointer;
  logic         [        SLOT_ID_W:0] free_pointer;
  logic                               write_cell;
  logic                               data_queued;

  // Sequencer
  logic                               busy;
  cell_kind_e                         kind;
  logic         [   BEAT_COUNT_W-1:0] beat_index;
  logic         [   BEAT_COUNT_W-1:0] beat_total;
  logic         [                3:0] tail_bytes;
  logic         [      SLOT_ID_W-1:0] slot;
  logic         [               11:0] idle_count;
  logic                               idle_due;
  logic                               sent_xoff;
  logic                               room;
  logic                               discard_data;
  logic                               discard_control;
  logic                               start_control;
  logic                               start_pause;
  logic                               pause_pending;
  logic                               pause_go;
  logic         [    NUM_CLASSES-1:0] pause_bits;
  message_t                           pause_message;
  logic                               start_data;
  logic                               start_idle;
  logic                               start_any;
  logic                               issue_payload;
  logic                               issue_trailer;
  logic                               issue;
  logic                               slot_last_read;
  logic                               boundary;

  // Data header not yet offered to the PCS
  logic                               header_waiting;
  logic                               header_waits;
  logic                               header_offered;
  logic                               rewind;
  logic                               free_deferred;
  logic                               free_slot;

  // Per-slot payload size and receiving adapter
  logic         [     CELL_LEN_W-1:0] slot_length     [         TX_CELLS];
  logic         [      RESTART_W-1:0] slot_epoch      [         TX_CELLS];
  logic         [     CELL_LEN_W-1:0] start_length;
  logic         [   BEAT_COUNT_W-1:0] start_beats;

  // Stage 1
  logic                               s1_valid;
  beat_kind_e                         s1_beat;
  cell_kind_e                         s1_kind;
  logic         [   BEAT_INDEX_W-1:0] s1_index;
  logic                               s1_last;
  logic         [                3:0] s1_tail_bytes;
  logic         [      ADAPTER_W-1:0] s1_peer;
  logic         [MESSAGE_COUNT_W-1:0] s1_count;
  cell_header_t                       s1_header;
  cell_header_t                       s1_fields;
  logic         [               15:0] s1_hec;
  logic         [         LINK_W-1:0] s1_payload;
  logic         [         LINK_W-1:0] s1_data;
  logic         [     LINK_BYTES-1:0] s1_byte_keep;
  logic         [      RESTART_W-1:0] s1_src_number;
  logic         [      RESTART_W-1:0] s1_dst_number;
  logic         [      RESTART_W-1:0] write_epoch;

  // Stage 2
  logic                               s2_valid;
  logic                               s2_header;
  logic                               s2_trailer;
  logic                               s2_data_header;
  logic                               s1_data_header;
  logic                               push;
  logic         [         LINK_W-1:0] s2_data;
  logic         [               31:0] crc_state;
  logic         [               31:0] crc_next;

  // Output queue
  logic         [         LINK_W-1:0] out_data;
  logic         [    OUT_COUNT_W-1:0] out_count;
  logic         [         LINK_W-1:0] out_entry       [        OUT_DEPTH];
  logic         [      OUT_DEPTH-1:0] out_header;
  logic         [      OUT_DEPTH-1:0] out_data_header;
  logic         [      OUT_INDEX_W:0] out_write;
  logic         [      OUT_INDEX_W:0] out_read;
  logic         [      OUT_INDEX_W:0] header_position;
  logic                               pop;
  logic                               beat_held;
  logic                               head_fresh;

  // RAM outputs
  cell_header_t                       stored_header;
  logic         [         LINK_W-1:0] stored_beat     [MAX_PAYLOAD_BEATS];

  // Accept whole cells
  assign cell_ready  = cfg.run && ((write_pointer - free_pointer) < (SLOT_ID_W + 1)'(TX_CELLS));
  assign write_cell  = cell_valid && cell_ready;
  assign data_queued = (write_pointer != start_pointer);

  always_ff @(posedge clk) begin
    if (write_cell) begin
      slot_length[write_pointer[SLOT_ID_W-1:0]]  <= cell_header.length;
      slot_epoch[write_pointer[SLOT_ID_W-1:0]]   <= write_epoch;
    end
  end

  bvx_ram_1r1w #(
      .DEPTH(TX_CELLS),
      .WIDTH(LINK_W),
      .READ_LATENCY(1)
  ) u_header_ram (
      .clk(clk),
      .rst_n(rst_n),
      .write(write_cell),
      .write_address(write_pointer[SLOT_ID_W-1:0]),
      .write_data(cell_header),
      .read(start_data),
      .read_address(start_pointer[SLOT_ID_W-1:0]),
      .read_data(stored_header)
  );

  for (genvar bank = 0; bank < MAX_PAYLOAD_BEATS; bank++) begin : g_bank
    bvx_ram_1r1w #(
        .DEPTH(TX_CELLS),
        .WIDTH(LINK_W),
        .READ_LATENCY(1)
    ) u_payload_ram (
        .clk(clk),
        .rst_n(rst_n),
        .write(write_cell),
        .write_address(write_pointer[SLOT_ID_W-1:0]),
        .write_data(cell_data[LINK_W*bank+:LINK_W]),
        .read(issue_payload && (kind == KIND_DATA) && (beat_index == BEAT_COUNT_W'(bank))),
        .read_address(slot),
        .read_data(stored_beat[bank])
    );
  end

  // Choose the next cell at a boundary
  assign room = (32'(out_count) + 32'(s1_valid) + 32'(s2_valid)) < OUT_DEPTH;

  // Start nothing behind a data header that has not reached the PCS, so a rewind drops only
  // that cell's beats
  assign header_waits = header_waiting && !header_offered;
  assign boundary = cfg.run && !busy && !header_waits;

  // Send an idle cell at once when xoff changes, so that the plane never waits for the refresh
  assign idle_due = (idle_count >= cfg.lnk_idle_interval) || (local_xoff != sent_xoff);
  assign pause_go = !flush && pause_pending;
  assign discard_data = boundary && flush && data_queued;
  assign discard_control = boundary && flush && !data_queued && control_valid;
  assign start_pause = boundary && room && pause_go;
  assign start_control = boundary && !flush && room && !pause_go && control_valid;
  assign start_data = boundary && !flush && room && !pause_go && !control_valid && data_queued
                      && !peer_xoff;
  assign start_idle = boundary && room && !pause_go && !(flush && data_queued) && !control_valid
                      && !(data_queued && !peer_xoff) && idle_due;
  assign start_any = start_pause || start_control || start_data || start_idle;

  assign start_length = slot_length[start_pointer[SLOT_ID_W-1:0]];
  assign start_beats = BEAT_COUNT_W'((start_length + CELL_LEN_W'(LINK_BYTES - 1)) >> 4);

  // Issue payload and trailer beats
  assign issue_payload = busy && room && (beat_index != beat_total);
  assign issue_trailer = busy && room && (beat_index == beat_total);
  assign issue = start_any || issue_payload || issue_trailer;
  assign slot_last_read = issue_trailer && (kind == KIND_DATA);

  // Take back a data cell whose header is still queued when the plane asserts xoff. Its beats
  // behind the header are dropped and the slot is started again once xoff clears. A flush takes it
  // back as well, so that it is discarded with the cells behind it.
  assign rewind = header_waits && (peer_xoff || flush);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_waiting <= 1'b0;
    end else if (start_data) begin
      header_waiting <= 1'b1;
    end else if (header_offered || rewind) begin
      header_waiting <= 1'b0;
    end
  end

  // Free the slot once its trailer is read and its header has been offered
  assign free_slot = (slot_last_read && !header_waits) || (free_deferred && header_offered);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_deferred <= 1'b0;
    end else if (rewind || header_offered) begin
      free_deferred <= 1'b0;
    end else if (slot_last_read && header_waits) begin
      free_deferred <= 1'b1;
    end
  end

  assign control_pop = start_control || discard_control;

  // Hold one multicast pause, the latest classes replacing older ones, for a link in service
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_pending <= 1'b0;
      pause_bits    <= '0;
    end else if (pause_send && in_service) begin
      pause_pending <= 1'b1;
      pause_bits    <= pause_classes;
    end else if (start_pause || flush) begin
      pause_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_pause) begin
      pause_message          <= '0;
      pause_message.msg_type <= MSG_MC_PAUSE;
      pause_message.total0   <= TOTAL_W'(pause_bits);
    end
  end
  assign control_discard = discard_control;
  assign message_read = issue_payload && (kind == KIND_CONTROL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      kind       <= KIND_IDLE;
      beat_index <= '0;
      beat_total <= '0;
      tail_bytes <= '0;
      slot       <= '0;
    end else if (rewind) begin
      busy <= 1'b0;
    end else if (start_any) begin
      busy       <= 1'b1;
      beat_index <= '0;
      if (start_pause) begin
        kind       <= KIND_PAUSE;
        beat_total <= BEAT_COUNT_W'(1);
        tail_bytes <= '0;
      end else if (start_control) begin
        kind       <= KIND_CONTROL;
        beat_total <= BEAT_COUNT_W'(control_count);
        tail_bytes <= '0;
      end else if (start_data) begin
        kind       <= KIND_DATA;
        beat_total <= start_beats;
        tail_bytes <= start_length[3:0];
        slot       <= start_pointer[SLOT_ID_W-1:0];
      end else begin
        kind       <= KIND_IDLE;
        beat_total <= '0;
        tail_bytes <= '0;
      end
    end else if (issue_payload) begin
      beat_index <= beat_index + 1'b1;
    end else if (issue_trailer) begin
      busy <= 1'b0;
    end
  end

  // Advance buffer pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      start_pointer <= '0;
      free_pointer  <= '0;
    end else begin
      if (write_cell) write_pointer <= write_pointer + 1'b1;
      if (rewind) start_pointer <= start_pointer - 1'b1;
      else if (start_data || discard_data) start_pointer <= start_pointer + 1'b1;
      if (free_slot || discard_data) free_pointer <= free_pointer + 1'b1;
    end
  end

  // Count cycles without a cell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (start_any) begin
      idle_count <= '0;
    end else if (idle_count != '1) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // Stage 1 registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid      <= 1'b0;
      s1_beat       <= BEAT_HEADER;
      s1_kind       <= KIND_IDLE;
      s1_index      <= '0;
      s1_last       <= 1'b0;
      s1_tail_bytes <= '0;
      s1_peer       <= '0;
      s1_count      <= '0;
    end else begin
      s1_valid <= issue && !rewind;
      if (start_any) begin
        s1_beat  <= BEAT_HEADER;
        s1_kind  <= start_pause ? KIND_PAUSE : start_control ? KIND_CONTROL
                    : (start_data ? KIND_DATA : KIND_IDLE);
        s1_peer  <= control_peer;
        s1_count <= control_count;
      end else if (issue) begin
        s1_beat       <= issue_trailer ? BEAT_TRAILER : BEAT_PAYLOAD;
        s1_kind       <= kind;
        s1_index      <= beat_index[BEAT_INDEX_W-1:0];
        s1_last       <= (beat_index + 1'b1) == beat_total;
        s1_tail_bytes <= tail_bytes;
      end
    end
  end

  // Take the receiver's number as a cell enters the buffer, so a cell queued before a restart
  // record changes never leaves under the new epoch
  assign write_epoch = (cfg.restart_enable && (cell_header.cell_type == CELL_UNICAST)
                        && peer_recorded[cell_header.dst_adapter]) ? peer_number[cell_header.dst_adapter] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_src_number <= '0;
      s1_dst_number <= '0;
    end else if (start_any) begin
      s1_src_number <= (cfg.restart_enable && !start_idle) ? cfg.restart_number : '0;
      s1_dst_number <= start_control ? control_epoch
                       : start_data ? slot_epoch[start_pointer[SLOT_ID_W-1:0]] : '0;
    end
  end

  // Build the header with the current xoff and its HEC
  always_comb begin
    s1_fields = '0;
    if (s1_kind == KIND_DATA) begin
      s1_fields = stored_header;
    end else if (s1_kind == KIND_PAUSE) begin
      s1_fields.cell_type   = CELL_MC_CONTROL;
      s1_fields.src_adapter = cfg.adapter_id;
      s1_fields.mc_group    = MC_GROUP_ALL;
      s1_fields.length      = CELL_LEN_W'(LINK_BYTES);
    end else begin
      s1_fields.cell_type   = (s1_kind == KIND_CONTROL) ? CELL_CONTROL : CELL_IDLE;
      s1_fields.src_adapter = cfg.adapter_id;
      if (s1_kind == KIND_CONTROL) begin
        s1_fields.dst_adapter = s1_peer;
        s1_fields.length      = CELL_LEN_W'({s1_count, 4'b0000});
      end
    end
    s1_fields.xoff     = local_xoff;
    s1_fields.reserved = {{(HEADER_RESERVED_W - 16){1'b0}}, s1_src_number, s1_dst_number};
    s1_fields.hec      = '0;
  end

  bvx_hec_beat u_hec (
      .covered(s1_fields[LINK_W-1:16]),
      .hec(s1_hec)
  );

  always_comb begin
    s1_header     = s1_fields;
    s1_header.hec = s1_hec;
  end

  // Zero bytes past the length in the last payload beat
  always_comb begin
    for (int byte_index = 0; byte_index < LINK_BYTES; byte_index++) begin
      s1_byte_keep[byte_index] = !s1_last || (s1_tail_bytes == '0)
                                 || (4'(byte_index) < s1_tail_bytes);
    end
  end

  always_comb begin
    case (s1_kind)
      KIND_DATA:  s1_payload = stored_beat[s1_index];
      KIND_PAUSE: s1_payload = pause_message;
      default:    s1_payload = message_data;
    endcase
    for (int byte_index = 0; byte_index < LINK_BYTES; byte_index++) begin
      if (!s1_byte_keep[byte_index]) s1_payload[8*byte_index+:8] = 8'h00;
    end
  end

  always_comb begin
    case (s1_beat)
      BEAT_HEADER:  s1_data = s1_header;
      BEAT_PAYLOAD: s1_data = s1_payload;
      default:      s1_data = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_xoff <= 1'b0;
    end else if (rewind) begin
      // The dropped header may have carried a change of local xoff, so have an idle cell sent
      sent_xoff <= !local_xoff;
    end else if (s1_valid && (s1_beat == BEAT_HEADER)) begin
      sent_xoff <= local_xoff;
    end
  end

  // Stage 2 registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid   <= 1'b0;
      s2_header  <= 1'b0;
      s2_trailer <= 1'b0;
    end else begin
      s2_valid       <= s1_valid && !rewind;
      s2_header      <= s1_valid && (s1_beat == BEAT_HEADER);
      s2_trailer     <= s1_valid && (s1_beat == BEAT_TRAILER);
      s2_data_header <= s1_data_header && !rewind;
    end
  end

  assign s1_data_header = s1_valid && (s1_beat == BEAT_HEADER) && (s1_kind == KIND_DATA);

  always_ff @(posedge clk) begin
    if (s1_valid) s2_data <= s1_data;
  end

  // Run the CRC over header and payload beats
  bvx_crc32_beat u_crc (
      .state(s2_header ? CRC32_INIT : crc_state),
      .beat(s2_data),
      .next_state(crc_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_state <= CRC32_INIT;
    end else if (s2_valid && !s2_trailer) begin
      crc_state <= crc_next;
    end
  end

  assign out_data = s2_trailer ? {{(LINK_W - 32) {1'b0}}, ~crc_state} : s2_data;

  // Output queue toward the PCS. The room check above keeps it from overflowing, and the bound
  // checker asserts the room. A rewind drops the beat in stage two unless the header is still in
  // stage one, and cuts the queue back to the header.
  assign push = s2_valid && !(rewind && !s1_data_header);
  assign pop = pcs_tx_valid && pcs_tx_ready;
  assign out_count = out_write - out_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_write       <= '0;
      out_read        <= '0;
      header_position <= '0;
      beat_held       <= 1'b0;
    end else begin
      if (rewind && !s1_data_header && !s2_data_header) out_write <= header_position;
      else if (push) out_write <= out_write + 1'b1;
      if (pop) out_read <= out_read + 1'b1;
      if (push && s2_data_header) header_position <= out_write;
      beat_held <= pcs_tx_valid && !pcs_tx_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (push) out_entry[out_write[OUT_INDEX_W-1:0]] <= out_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_header      <= '0;
      out_data_header <= '0;
    end else if (push) begin
      out_header[out_write[OUT_INDEX_W-1:0]]      <= s2_header;
      out_data_header[out_write[OUT_INDEX_W-1:0]] <= s2_data_header;
    end
  end

  assign pcs_tx_valid = (out_write != out_read);
  assign pcs_tx_data = out_entry[out_read[OUT_INDEX_W-1:0]];

  // Count a cell as its header is first offered
  assign head_fresh = pcs_tx_valid && !beat_held && out_header[out_read[OUT_INDEX_W-1:0]];
  assign header_offered = head_fresh && out_data_header[out_read[OUT_INDEX_W-1:0]];

  // Status and events
  assign tx_empty = (write_pointer == free_pointer) && control_empty && !pause_pending && !busy
                    && !s1_valid && !s2_valid && (out_count == '0);
  assign cell_out = head_fresh;
  assign cell_flushed = discard_data || discard_control;

endmodule

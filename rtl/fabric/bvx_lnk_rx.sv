// Link receive delineation and checking

module bvx_lnk_rx
  import bvx_pkg::*;
#(
  parameter int unsigned RX_CELLS = 64,
  parameter int unsigned MESSAGE_DEPTH = 2 * MAX_CTL_MESSAGES
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  config_t                          cfg,
  input  logic          [      LINK_W-1:0] pcs_rx_data,
  input  logic                             pcs_rx_valid,
  input  logic                             pcs_block_lock,
  input  logic [NUM_ADAPTERS-1:0][RESTART_W-1:0] peer_number,
  input  logic          [NUM_ADAPTERS-1:0] peer_recorded,
  output logic                             cell_valid,
  input  logic                             cell_ready,
  output cell_header_t                     cell_header,
  output logic          [      SLOT_W-1:0] cell_data,
  output logic                             msg_valid,
  input  logic                             msg_ready,
  output peer_message_t                    msg,
  output logic                             reach_valid,
  output logic          [     PLANE_W-1:0] reach_plane,
  output logic          [NUM_ADAPTERS-1:0] reach_adapters,
  output logic                             hec_error,
  output logic                             crc_error,
  output logic                             cell_good,
  output logic                             cell_overflow,
  output logic                             cell_misrouted,
  output logic                             message_dropped,
  output logic                             epoch_cell,
  output logic                             epoch_message,
  output logic          [ NUM_CLASSES-1:0] pause_classes,
  output logic                             peer_xoff,
  output logic                             local_xoff
);

  localparam int unsigned SLOT_ID_W = $clog2(RX_CELLS);
  localparam int unsigned MESSAGE_ID_W = $clog2(MESSAGE_DEPTH);
  localparam int unsigned BEAT_INDEX_W = $clog2(MAX_PAYLOAD_BEATS);

  typedef enum logic [1:0] {
    PHASE_HUNT    = 2'd0,
    PHASE_HEADER  = 2'd1,
    PHASE_PAYLOAD = 2'd2,
    PHASE_TRAILER = 2'd3
  } phase_e;

  typedef enum logic [2:0] {
    TAKE_DATA     = 3'd0,
    TAKE_CONTROL  = 3'd1,
    TAKE_REACH    = 3'd2,
    TAKE_IDLE     = 3'd3,
    TAKE_OVERFLOW = 3'd4,
    TAKE_NONE     = 3'd5
  } take_e;

  // Input register
  logic                            beat_valid;
  logic         [      LINK_W-1:0] beat;

  // Delineation state
  phase_e                          phase;
  take_e                           take;
  logic         [BEAT_COUNT_W-1:0] beat_index;
  logic         [BEAT_COUNT_W-1:0] beat_total;
  logic         [   ADAPTER_W-1:0] source;
  logic         [            31:0] crc_state;
  logic         [            31:0] crc_next;
  logic         [NUM_ADAPTERS-1:0] reach_bitmap;

  // Header decode, of which routing reads only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t                    header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            header_good;
  logic         [            15:0] beat_hec;
  logic         [BEAT_COUNT_W-1:0] header_beats;
  logic                            for_us;
  take_e                           header_take;
  logic                            at_header;
  logic                            header_found;
  logic                            header_lost;
  logic                            at_payload;
  logic                            at_trailer;
  logic                            trailer_good;
  logic                            trailer_kept;

  // Epoch of the cell, checked against the record of its sender
  logic                            header_epoch_match;
  logic                            epoch_match;
  logic                            data_cell;
  logic                            control_cell;
  logic                            epoch_block;

  // Receive buffer
  logic         [     SLOT_ID_W:0] commit_pointer;
  logic         [     SLOT_ID_W:0] head_pointer;
  logic         [     SLOT_ID_W:0] pending;
  logic                            cell_commit;
  logic                            slot_free;
  logic                            cell_loaded;
  logic                            cell_pop;
  logic                            cell_read;
  logic         [     SLOT_ID_W:0] free_cells;

  // Message buffer
  logic         [  MESSAGE_ID_W:0] stage_pointer;
  logic         [  MESSAGE_ID_W:0] message_commit;
  logic         [  MESSAGE_ID_W:0] message_head;
  logic         [  MESSAGE_ID_W:0] message_pending;
  logic                            message_room;
  logic                            message_write;
  logic                            message_commit_now;
  logic                            message_abort;
  logic                            message_loaded;
  logic                            message_pop;
  logic                            message_fetch;

  // Multicast pause, taken out of control cells beside the message store. Only the type and
  // the class bits of the beat are read.
  /* verilator lint_off UNUSEDSIGNAL */
  message_t                        beat_message;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            pause_beat;
  logic         [ NUM_CLASSES-1:0] pause_stage;

  // Register the PCS beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= pcs_rx_valid && pcs_block_lock && cfg.run;
    end
  end

  always_ff @(posedge clk) begin
    if (pcs_rx_valid) beat <= pcs_rx_data;
  end

  // Decode a candidate header
  assign header = cell_header_t'(beat);
  bvx_hec_beat u_hec (
      .covered(beat[LINK_W-1:16]),
      .hec(beat_hec)
  );

  assign header_good = (beat_hec == header.hec) && (header.length <= CELL_LEN_W'(SLOT_BYTES));
  assign header_beats = BEAT_COUNT_W'((header.length + CELL_LEN_W'(LINK_BYTES - 1)) >> 4);
  assign for_us = (header.dst_adapter == cfg.adapter_id);
  assign slot_free = pending < (SLOT_ID_W + 1)'(RX_CELLS);

  always_comb begin
    case (header.cell_type)
      CELL_UNICAST, CELL_MULTICAST: begin
        if ((header.length == '0) || ((header.cell_type == CELL_UNICAST) && !for_us)) begin
          header_take = TAKE_NONE;
        end else begin
          header_take = slot_free ? TAKE_DATA : TAKE_OVERFLOW;
        end
      end
      CELL_CONTROL, CELL_MC_CONTROL: begin
        header_take = ((for_us || (header.cell_type == CELL_MC_CONTROL)) && (header.length[3:0] == '0)
                       && (header.length != '0)
                       && (header.length <= CELL_LEN_W'(MAX_CTL_MESSAGES * LINK_BYTES)))
                      ? TAKE_CONTROL : TAKE_NONE;
      end
      CELL_REACH: header_take = (header.length == CELL_LEN_W'(LINK_BYTES)) ? TAKE_REACH : TAKE_NONE;
      CELL_IDLE: header_take = (header.length == '0) ? TAKE_IDLE : TAKE_NONE;
      default: header_take = TAKE_NONE;
    endcase
  end

  // Compare the epoch beside the HEC, a multicast cell by its sender number alone
  assign header_epoch_match = peer_recorded[header.src_adapter]
                              && (peer_number[header.src_adapter] == header.reserved[15:8])
                              && ((header.cell_type == CELL_MULTICAST)
                                  || (header.reserved[7:0] == cfg.restart_number));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_match  <= 1'b1;
      data_cell    <= 1'b0;
      control_cell <= 1'b0;
    end else if (header_found) begin
      epoch_match  <= !cfg.restart_enable || header_epoch_match;
      data_cell    <= (header.cell_type == CELL_UNICAST) || (header.cell_type == CELL_MULTICAST);
      control_cell <= (header.cell_type == CELL_CONTROL);
    end
  end

  // Classify the current beat
  assign at_header = beat_valid && ((phase == PHASE_HUNT) || (phase == PHASE_HEADER));
  assign header_found = at_header && header_good;
  assign header_lost = at_header && !header_good && (phase == PHASE_HEADER);
  assign at_payload = beat_valid && (phase == PHASE_PAYLOAD);
  assign at_trailer = beat_valid && (phase == PHASE_TRAILER);
  assign trailer_good = (beat[31:0] == ~crc_state) && (beat[LINK_W-1:32] == '0);
  assign trailer_kept = trailer_good && !(data_cell && !epoch_match);

  // Step the delineation state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase      <= PHASE_HUNT;
      take       <= TAKE_NONE;
      beat_index <= '0;
      beat_total <= '0;
      source     <= '0;
    end else if (!pcs_block_lock || !cfg.run) begin
      phase <= PHASE_HUNT;
    end else if (header_found) begin
      phase      <= (header_beats == '0) ? PHASE_TRAILER : PHASE_PAYLOAD;
      take       <= header_take;
      beat_index <= '0;
      beat_total <= header_beats;
      source     <= header.src_adapter;
    end else if (header_lost) begin
      phase <= PHASE_HUNT;
    end else if (at_payload) begin
      beat_index <= beat_index + 1'b1;
      if (beat_index + 1'b1 == beat_total) phase <= PHASE_TRAILER;
    end else if (at_trailer) begin
      phase <= PHASE_HEADER;
    end
  end

  // Run the CRC over header and payload beats
  bvx_crc32_beat u_crc (
      .state(header_found ? CRC32_INIT : crc_state),
      .beat(beat),
      .next_state(crc_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_state <= CRC32_INIT;
    end else if (header_found || at_payload) begin
      crc_state <= crc_next;
    end
  end

  // Keep the far end's xoff from every good header
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_xoff <= 1'b0;
    end else if (header_found) begin
      peer_xoff <= header.xoff;
    end
  end

  // Capture reachability
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reach_plane  <= '0;
      reach_bitmap <= '0;
    end else begin
      if (header_found && (header_take == TAKE_REACH))
        reach_plane <= header.src_adapter[PLANE_W-1:0];
      if (at_payload && (take == TAKE_REACH)) reach_bitmap <= beat[NUM_ADAPTERS-1:0];
    end
  end

  assign reach_adapters = reach_bitmap;

  // Commit or drop at the trailer
  assign reach_valid = at_trailer && trailer_good && (take == TAKE_REACH);
  assign hec_error = header_lost;
  assign crc_error = at_trailer && !trailer_good;
  assign epoch_cell = at_trailer && trailer_good && data_cell && !epoch_match;
  assign cell_overflow = at_trailer && trailer_kept && (take == TAKE_OVERFLOW);
  assign cell_good = at_trailer && trailer_kept && (take != TAKE_NONE) && (take != TAKE_OVERFLOW);
  assign cell_misrouted = at_trailer && trailer_kept && (take == TAKE_NONE);

  // Receive buffer banks, one per payload beat plus the header. The count of committed cells is
  // kept in its own register, because a pointer difference ahead of the read enable of 17 RAMs
  // left too little time to buffer it.
  assign cell_commit = at_trailer && trailer_kept && (take == TAKE_DATA);
  assign cell_pop = cell_loaded && cell_ready;
  assign cell_read = (!cell_loaded && (pending != '0)) || (cell_pop && (pending[SLOT_ID_W:1] != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_pointer <= '0;
      head_pointer   <= '0;
      pending        <= '0;
      cell_loaded    <= 1'b0;
    end else begin
      if (cell_commit) commit_pointer <= commit_pointer + 1'b1;
      if (cell_pop) head_pointer <= head_pointer + 1'b1;
      if (cell_commit && !cell_pop) pending <= pending + 1'b1;
      else if (cell_pop && !cell_commit) pending <= pending - 1'b1;
      if (cell_read) cell_loaded <= 1'b1;
      else if (cell_pop) cell_loaded <= 1'b0;
    end
  end

  assign cell_valid = cell_loaded;

  bvx_ram_1r1w #(
      .DEPTH(RX_CELLS),
      .WIDTH(LINK_W),
      .READ_LATENCY(1)
  ) u_header_ram (
      .clk(clk),
      .rst_n(rst_n),
      .write(header_found && (header_take == TAKE_DATA)),
      .write_address(commit_pointer[SLOT_ID_W-1:0]),
      .write_data(beat),
      .read(cell_read),
      .read_address(cell_pop ? (head_pointer[SLOT_ID_W-1:0] + 1'b1) : head_pointer[SLOT_ID_W-1:0]),
      .read_data(cell_header)
  );

  for (genvar bank = 0; bank < MAX_PAYLOAD_BEATS; bank++) begin : g_bank
    bvx_ram_1r1w #(
        .DEPTH(RX_CELLS),
        .WIDTH(LINK_W),
        .READ_LATENCY(1)
    ) u_payload_ram (
        .clk(clk),
        .rst_n(rst_n),
        .write(at_payload && (take == TAKE_DATA) && (beat_index[BEAT_INDEX_W-1:0] == BEAT_INDEX_W'(bank))),
        .write_address(commit_pointer[SLOT_ID_W-1:0]),
        .write_data(beat),
        .read(cell_read),
        .read_address(cell_pop ? (head_pointer[SLOT_ID_W-1:0] + 1'b1) : head_pointer[SLOT_ID_W-1:0]),
        .read_data(cell_data[LINK_W*bank+:LINK_W])
    );
  end

  // Raise xoff at the level and release at the higher level, both in free cells
  assign free_cells = (SLOT_ID_W + 1)'(RX_CELLS) - pending
                      - (SLOT_ID_W + 1)'((phase == PHASE_PAYLOAD || phase == PHASE_TRAILER)
                                         && (take == TAKE_DATA));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_xoff <= 1'b0;
    end else if (8'(free_cells) <= cfg.lnk_xoff_level) begin
      local_xoff <= 1'b1;
    end else if (8'(free_cells) >= cfg.lnk_xon_level) begin
      local_xoff <= 1'b0;
    end
  end

  // Stage messages and commit them with a good CRC
  assign message_pending = message_commit - message_head;
  assign message_room = (stage_pointer - message_head) < (MESSAGE_ID_W + 1)'(MESSAGE_DEPTH);
  assign beat_message = message_t'(beat);
  assign epoch_block = at_payload && (take == TAKE_CONTROL) && control_cell && !epoch_match
                       && (beat_message.msg_type != MSG_RESTART);
  assign epoch_message = epoch_block;
  assign pause_beat = at_payload && (take == TAKE_CONTROL) && !epoch_block
                      && (beat_message.msg_type == MSG_MC_PAUSE);
  assign message_write = at_payload && (take == TAKE_CONTROL) && !epoch_block && !pause_beat && message_room;
  assign message_dropped = at_payload && (take == TAKE_CONTROL) && !epoch_block && !pause_beat
                           && !message_room;

  // Collect pause classes over the cell and report them with a good CRC. They skip the message
  // store so that grants waiting there never delay a pause.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_stage   <= '0;
      pause_classes <= '0;
    end else begin
      pause_classes <= (message_commit_now) ? pause_stage : '0;
      if (header_found) pause_stage <= '0;
      else if (pause_beat) pause_stage <= pause_stage | beat_message.total0[NUM_CLASSES-1:0];
    end
  end
  assign message_commit_now = at_trailer && trailer_good && (take == TAKE_CONTROL);
  assign message_abort = !message_commit_now && (at_trailer || !pcs_block_lock || !cfg.run);
  assign message_pop = message_loaded && msg_ready;
  assign message_fetch = (!message_loaded && (message_pending != '0))
                         || (message_pop && (message_pending > (MESSAGE_ID_W + 1)'(1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_pointer  <= '0;
      message_commit <= '0;
      message_head   <= '0;
      message_loaded <= 1'b0;
    end else begin
      if (message_commit_now) message_commit <= stage_pointer;
      if (message_abort) stage_pointer <= message_commit;
      else if (message_write) stage_pointer <= stage_pointer + 1'b1;
      if (message_pop) message_head <= message_head + 1'b1;
      if (message_fetch) message_loaded <= 1'b1;
      else if (message_pop) message_loaded <= 1'b0;
    end
  end

  assign msg_valid = message_loaded;

  bvx_ram_1r1w #(
      .DEPTH(MESSAGE_DEPTH),
      .WIDTH($bits(peer_message_t)),
      .READ_LATENCY(1)
  ) u_message_ram (
      .clk(clk),
      .rst_n(rst_n),
      .write(message_write),
      .write_address(stage_pointer[MESSAGE_ID_W-1:0]),
      .write_data({source, beat}),
      .read(message_fetch),
      .read_address(message_pop ? (message_head[MESSAGE_ID_W-1:0] + 1'b1)
                                : message_head[MESSAGE_ID_W-1:0]),
      .read_data(msg)
  );

endmodule
